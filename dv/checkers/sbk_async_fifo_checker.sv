// =============================================================================
// sbk_async_fifo_checker.sv : sample FIFO order and progress assertions
// =============================================================================

module sbk_async_fifo_checker #(
  parameter int WIDTH = 40,
  parameter int DEPTH = 8
) (
  input logic             fe_clk,
  input logic             fe_rst_n,
  input logic             fe_open,
  input logic             push,
  input logic [WIDTH-1:0] push_data,
  input logic             full,
  input logic             clk,
  input logic             rst_n,
  input logic             core_open,
  input logic             pop,
  input logic [WIDTH-1:0] pop_data,
  input logic             empty
);

  localparam int PTR_W = $clog2(DEPTH);

  // Reference queue, restarted while the link is down
  logic [WIDTH-1:0] model [2*DEPTH];
  logic [PTR_W+1:0] written;
  logic [PTR_W+1:0] read;
  logic             linked;

  assign linked = rst_n && fe_rst_n && core_open && fe_open;

  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n || !fe_open) begin
      written <= '0;
    end else if (push && !full) begin
      model[written[PTR_W:0]] <= push_data;
      written                 <= written + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !core_open) read <= '0;
    else if (pop && !empty) read <= read + 1'b1;
  end

  // ===========================================================================
  // Level, order and progress
  // ===========================================================================

  assert_fifo_level :
  assert property (@(posedge clk) disable iff (!linked)
    (written - read) <= (PTR_W + 2)'(DEPTH))
  else $error("sbk_async_fifo: more than %0d entries held", DEPTH);

  assert_fifo_nonempty :
  assert property (@(posedge clk) disable iff (!linked) !empty |-> written != read)
  else $error("sbk_async_fifo: not empty with nothing written");

  assert_fifo_order :
  assert property (@(posedge clk) disable iff (!linked)
    !empty |-> pop_data == model[read[PTR_W:0]])
  else $error("sbk_async_fifo: entry leaves out of order");

  assert_fifo_visible :
  assert property (@(posedge clk) disable iff (!linked)
    not ((empty && (written != read)) [*4]))
  else $error("sbk_async_fifo: a stored entry stays hidden");

  assert_fifo_room :
  assert property (@(posedge fe_clk) disable iff (!linked)
    not ((full && ((written - read) != (PTR_W + 2)'(DEPTH))) [*4]))
  else $error("sbk_async_fifo: freed room stays hidden");

endmodule

bind sbk_async_fifo sbk_async_fifo_checker #(
  .WIDTH(WIDTH),
  .DEPTH(DEPTH)
) u_async_fifo_checker (
  .fe_clk   (fe_clk),
  .fe_rst_n (fe_rst_n),
  .fe_open  (fe_open),
  .push     (push),
  .push_data(push_data),
  .full     (full),
  .clk      (clk),
  .rst_n    (rst_n),
  .core_open(core_open),
  .pop      (pop),
  .pop_data (pop_data),
  .empty    (empty)
);
