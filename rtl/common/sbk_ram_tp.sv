// =============================================================================
// sbk_ram_tp.sv : one-read one-write RAM wrapper
// =============================================================================

module sbk_ram_tp #(
  parameter int WIDTH = 36,
  parameter int DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     wr_en,
  input  logic [$clog2(DEPTH)-1:0] wr_addr,
  input  logic [WIDTH-1:0]         wr_data,
  input  logic                     rd_en,
  input  logic [$clog2(DEPTH)-1:0] rd_addr,
  output logic [WIDTH-1:0]         rd_data
);

  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] array_q;

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) array_q <= mem[rd_addr];
  end

  // output register
  always_ff @(posedge clk) rd_data <= array_q;

endmodule
