// =============================================================================
// sbk_ram_sp_formal.sv : single-port RAM stand-in with no contents
// =============================================================================

// The proofs look at the addresses and enables alone, so read data is left
// at zero and the arrays are kept out of the state.
module sbk_ram_sp #(
  parameter int WIDTH = 36,
  parameter int DEPTH = 2048
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [WIDTH-1:0]         wdata,
  output logic [WIDTH-1:0]         rdata
);

  assign rdata = '0;

endmodule
