// =============================================================================
// sbk_ram_sp.sv : single-port RAM wrapper
// =============================================================================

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

  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] array_q;

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      else    array_q   <= mem[addr];
    end
  end

  // output register
  always_ff @(posedge clk) rdata <= array_q;

endmodule
