// =============================================================================
// sbk_ram_tp_formal.sv : landing RAM stand-in with no contents
// =============================================================================

// The proofs look at control alone, so read data is left at zero and the
// wide landing array is kept out of the state.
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

  assign rd_data = '0;

endmodule
