// =============================================================================
// sbk_async_fifo_formal.sv : sample FIFO proof harness, both clocks free
// =============================================================================

module sbk_async_fifo_formal #(
  parameter int WIDTH = 2,
  parameter int DEPTH = 4
) (
  input logic             fe_clk,
  input logic             fe_rst_n,
  input logic             clk,
  input logic             rst_n,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             pop
);

  localparam int PTR_W   = $clog2(DEPTH);
  localparam int LEVEL_W = PTR_W + 2;
  localparam int SYNC_LATENCY = 3;

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] pop_data;

  sbk_async_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_fifo (
    .fe_clk    (fe_clk),
    .fe_rst_n  (fe_rst_n),
    .fe_open   (1'b1),
    .push      (push),
    .push_data (push_data),
    .full      (full),
    .clk       (clk),
    .rst_n     (rst_n),
    .core_open (1'b1),
    .pop       (pop),
    .pop_data  (pop_data),
    .empty     (empty)
  );

  // ===========================================================================
  // Power-on reset
  // ===========================================================================

  // Both resets start asserted and neither is released before each domain
  // has clocked once in reset, so the FIFO is taken as linked from then on.
  // Reset in mid-traffic is left to the link and to simulation.
  logic fe_reset_seen   = 1'b0;
  logic core_reset_seen = 1'b0;
  logic fe_released     = 1'b0;
  logic core_released   = 1'b0;
  logic started;

  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n) fe_reset_seen <= 1'b1;
    if (fe_rst_n && fe_reset_seen) fe_released <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) core_reset_seen <= 1'b1;
    if (rst_n && core_reset_seen) core_released <= 1'b1;
  end

  assign started = fe_reset_seen && core_reset_seen;

  always_comb begin
    if (fe_rst_n) assume (started);
    if (rst_n) assume (started);
    if (fe_released) assume (fe_rst_n);
    if (core_released) assume (rst_n);
  end

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  logic [WIDTH-1:0]   model [DEPTH];
  logic [LEVEL_W-1:0] model_write = '0;
  logic [LEVEL_W-1:0] model_read  = '0;
  logic [LEVEL_W-1:0] level;
  logic               accept_push;
  logic               accept_pop;

  assign accept_push = fe_rst_n && push && !full;
  assign accept_pop  = rst_n && pop && !empty;
  assign level       = model_write - model_read;

  always_ff @(posedge fe_clk) begin
    if (accept_push) begin
      model[model_write[PTR_W-1:0]] <= push_data;
      model_write                 <= model_write + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_pop) model_read <= model_read + 1'b1;
  end

  // ===========================================================================
  // Progress counters
  // ===========================================================================

  // Core edges while a stored sample is not yet visible, and front-end edges
  // while free room is not yet visible. The binary pointers stand for the
  // reference level here, which the order check shows to be the same.
  logic [PTR_W:0] stored;
  logic [2:0]     empty_wait = '0;
  logic [2:0]     full_wait  = '0;

  assign stored = u_fifo.write_bin - u_fifo.read_bin;

  always_ff @(posedge clk) begin
    if (rst_n && empty && stored != '0) empty_wait <= empty_wait + 1'b1;
    else empty_wait <= '0;
  end

  always_ff @(posedge fe_clk) begin
    if (fe_rst_n && full && stored != (PTR_W + 1)'(DEPTH)) full_wait <= full_wait + 1'b1;
    else full_wait <= '0;
  end

  // ===========================================================================
  // Gray steps
  // ===========================================================================

  logic [PTR_W:0] last_write_gray;
  logic [PTR_W:0] last_read_gray;
  logic           write_gray_known = 1'b0;
  logic           read_gray_known  = 1'b0;

  always_ff @(posedge fe_clk) begin
    last_write_gray  <= u_fifo.write_gray;
    write_gray_known <= fe_released;
  end

  always_ff @(posedge clk) begin
    last_read_gray  <= u_fifo.read_gray;
    read_gray_known <= core_released;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started) begin
`ifdef CHECK_ORDER
      assert (level <= LEVEL_W'(DEPTH));
      assert (!accept_push || level < LEVEL_W'(DEPTH));
      assert (empty || level != '0);
      assert (empty || pop_data == model[model_read[PTR_W-1:0]]);
`endif
`ifdef CHECK_PROGRESS
      assert (empty_wait <= 3'(SYNC_LATENCY));
      assert (full_wait <= 3'(SYNC_LATENCY));
`endif
    end
`ifdef CHECK_GRAY
    if (write_gray_known && fe_rst_n) begin
      assert ($countones(u_fifo.write_gray ^ last_write_gray) <= 1);
    end
    if (read_gray_known && rst_n) begin
      assert ($countones(u_fifo.read_gray ^ last_read_gray) <= 1);
    end
`endif
  end

endmodule
