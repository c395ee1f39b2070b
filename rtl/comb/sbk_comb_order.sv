// =============================================================================
// sbk_comb_order.sv : phase order FIFO of ready window indices
// =============================================================================

module sbk_comb_order
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  parameter  int WIDTH   = SEQ_W + WIN_IDX_W,
  // Live entries never pass one window, so stale ones only slow the writes.
  parameter  int DEPTH   = W_MAX,
  localparam int ADDR_W  = $clog2(DEPTH),
  localparam int FILL_W  = $clog2(DEPTH + 1),
  localparam int SKID    = 4,
  localparam int SKID_W  = 2,
  localparam int LATENCY = 2,
  localparam int MARGIN  = 4
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             push,
  input  logic [WIDTH-1:0] push_entry,
  output logic             head_valid,
  output logic [WIDTH-1:0] head_entry,
  input  logic             pop,
  output logic             almost_full
);

  logic [ ADDR_W-1:0]            wr_addr;
  logic [ ADDR_W-1:0]            fetch_addr;
  logic [ FILL_W-1:0]            stored;
  logic [ FILL_W-1:0]            occupancy;
  logic [   SKID_W:0]            skid_count;
  logic [   SKID_W:0]            in_flight;
  logic [LATENCY-1:0]            fetch_pipe;
  logic                          fetch;
  logic [  WIDTH-1:0]            fetch_data;
  logic [   SKID-1:0][WIDTH-1:0] skid;
  logic [ SKID_W-1:0]            skid_rd;
  logic [ SKID_W-1:0]            skid_wr;

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr);
    return (addr == ADDR_W'(DEPTH - 1)) ? '0 : addr + 1'b1;
  endfunction

  // ===========================================================================
  // Entry RAM
  // ===========================================================================

  assign fetch = rst_n && (stored != '0) && ((skid_count + in_flight) < (SKID_W + 1)'(SKID));

  sbk_ram_tp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_addr),
      .wr_data(push_entry),
      .rd_en  (fetch),
      .rd_addr(fetch_addr),
      .rd_data(fetch_data)
  );

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < LATENCY; i++) in_flight += (SKID_W + 1)'(fetch_pipe[i]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_addr    <= '0;
      fetch_addr <= '0;
      stored     <= '0;
      fetch_pipe <= '0;
      skid_count <= '0;
      skid_rd    <= '0;
      skid_wr    <= '0;
    end else begin
      if (push) wr_addr <= next_addr(wr_addr);
      if (fetch) fetch_addr <= next_addr(fetch_addr);
      stored     <= stored + FILL_W'(push) - FILL_W'(fetch);
      fetch_pipe <= {fetch_pipe[LATENCY-2:0], fetch};
      if (fetch_pipe[LATENCY-1]) skid_wr <= skid_wr + 1'b1;
      if (pop) skid_rd <= skid_rd + 1'b1;
      skid_count <= skid_count + (SKID_W + 1)'(fetch_pipe[LATENCY-1]) - (SKID_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_pipe[LATENCY-1]) skid[skid_wr] <= fetch_data;
  end

  // ===========================================================================
  // Head and fill level
  // ===========================================================================

  assign head_valid = (skid_count != '0);
  assign head_entry = skid[skid_rd];
  assign occupancy  = stored + FILL_W'(in_flight) + FILL_W'(skid_count);

  always_ff @(posedge clk) begin
    if (!rst_n) almost_full <= 1'b0;
    else almost_full <= (occupancy >= FILL_W'(DEPTH - MARGIN));
  end

endmodule
