// =============================================================================
// sbk_async_fifo.sv : Gray-pointer sample FIFO, front end to core
// =============================================================================

module sbk_async_fifo #(
  parameter int WIDTH = 40,
  parameter int DEPTH = 8
) (
  // write side, front-end clock
  input  logic             fe_clk,
  input  logic             fe_rst_n,
  input  logic             fe_open,
  input  logic             push,
  input  logic [WIDTH-1:0] push_data,
  output logic             full,

  // read side, core clock
  input  logic             clk,
  input  logic             rst_n,
  input  logic             core_open,
  input  logic             pop,
  output logic [WIDTH-1:0] pop_data,
  output logic             empty
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] entries [DEPTH];
  logic [PTR_W:0]   write_bin;
  logic [PTR_W:0]   write_gray;
  logic [PTR_W:0]   read_bin;
  logic [PTR_W:0]   read_gray;
  logic [PTR_W:0]   write_gray_sync;
  logic [PTR_W:0]   read_gray_sync;
  logic [PTR_W:0]   write_bin_next;
  logic [PTR_W:0]   read_bin_next;
  logic             fe_rst_n_q;

  function automatic logic [PTR_W:0] to_gray(input logic [PTR_W:0] value);
    return value ^ (value >> 1);
  endfunction

  // ===========================================================================
  // Write side, held at zero until linked
  // ===========================================================================

  assign full           = write_gray == {~read_gray_sync[PTR_W:PTR_W-1], read_gray_sync[PTR_W-2:0]};
  assign write_bin_next = write_bin + 1'b1;

  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n || !fe_open) begin
      write_bin  <= '0;
      write_gray <= '0;
    end else if (push && !full) begin
      write_bin  <= write_bin_next;
      write_gray <= to_gray(write_bin_next);
    end
  end

  always_ff @(posedge fe_clk) begin
    if (fe_open && push && !full) entries[write_bin[PTR_W-1:0]] <= push_data;
  end

  // The read pointer's synchronizer takes the front-end reset through a
  // register, for the reason given in sbk_ingest_link.
  always_ff @(posedge fe_clk) fe_rst_n_q <= fe_rst_n;

  sbk_sync #(
    .WIDTH  (PTR_W + 1),
    .STAGES (3)
  ) u_read_to_fe (
    .clk   (fe_clk),
    .rst_n (fe_rst_n_q),
    .d     (read_gray),
    .q     (read_gray_sync)
  );

  // ===========================================================================
  // Read side, held at zero until linked
  // ===========================================================================

  assign empty         = !core_open || (read_gray == write_gray_sync);
  assign read_bin_next = read_bin + 1'b1;
  assign pop_data      = entries[read_bin[PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n || !core_open) begin
      read_bin  <= '0;
      read_gray <= '0;
    end else if (pop && !empty) begin
      read_bin  <= read_bin_next;
      read_gray <= to_gray(read_bin_next);
    end
  end

  sbk_sync #(
    .WIDTH  (PTR_W + 1),
    .STAGES (3)
  ) u_write_to_core (
    .clk   (clk),
    .rst_n (rst_n),
    .d     (write_gray),
    .q     (write_gray_sync)
  );

endmodule
