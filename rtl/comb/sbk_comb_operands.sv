// =============================================================================
// sbk_comb_operands.sv : operand alignment and operand register file
// =============================================================================

module sbk_comb_operands
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int LATENCY = 2,
  localparam int SLOT_W = 1,
  localparam int ROUND_ADD_W = MANT_W + 2
) (
  input logic                         clk,
  input logic                         rst_n,
  input sbk_comb_bin_t [CONTEXTS-1:0] bin_setup,

  // reads issued to the planes
  input  logic                         rd_valid,
  input  sbk_comb_token_t              rd_token,
  input  sbk_cplx_t       [PLANES-1:0] rd_data,
  output logic                         ready,

  // register file head
  output logic                         head_valid,
  output sbk_comb_token_t              head_token,
  output sbk_cplx_t       [PLANES-1:0] head_operands,
  input  logic                         pop
);

  logic            [LATENCY-1:0] pipe_valid;
  sbk_comb_token_t [LATENCY-1:0] pipe_token;
  sbk_comb_token_t               arrive_token;
  logic                          arrive;
  sbk_cplx_t       [ PLANES-1:0] aligned;

  sbk_cplx_t       [OPERAND_SLOTS-1:0][PLANES-1:0] slot_operands;
  sbk_comb_token_t [OPERAND_SLOTS-1:0]             slot_token;
  logic            [       SLOT_W-1:0]             slot_rd;
  logic            [       SLOT_W-1:0]             slot_wr;
  logic            [         SLOT_W:0]             slot_count;
  logic            [         SLOT_W:0]             in_flight;

  // ===========================================================================
  // Alignment to the largest exponent
  // ===========================================================================

  function automatic logic signed [MANT_W-1:0] align(input logic signed [MANT_W-1:0] value,
                                                     input shift_t shift);
    logic signed [ROUND_ADD_W-1:0] rounded;
    rounded = ROUND_ADD_W'(value);
    if (shift != '0) rounded = rounded + (ROUND_ADD_W'(1) << (shift - 1'b1));
    return MANT_W'(rounded >>> shift);
  endfunction

  assign arrive       = pipe_valid[LATENCY-1];
  assign arrive_token = pipe_token[LATENCY-1];

  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      aligned[p].re = align(rd_data[p].re, bin_setup[arrive_token.ctx].shift[p]);
      aligned[p].im = align(rd_data[p].im, bin_setup[arrive_token.ctx].shift[p]);
    end
  end

  // ===========================================================================
  // Read pipeline and slots
  // ===========================================================================

  always_comb begin
    in_flight = '0;
    for (int i = 0; i < LATENCY; i++) in_flight += (SLOT_W + 1)'(pipe_valid[i]);
  end

  assign ready = (slot_count + in_flight) < (SLOT_W + 1)'(OPERAND_SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      slot_rd    <= '0;
      slot_wr    <= '0;
      slot_count <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LATENCY-2:0], rd_valid};
      if (arrive) slot_wr <= slot_wr + 1'b1;
      if (pop) slot_rd <= slot_rd + 1'b1;
      slot_count <= slot_count + (SLOT_W + 1)'(arrive) - (SLOT_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    pipe_token <= {pipe_token[LATENCY-2:0], rd_token};
    if (arrive) begin
      slot_operands[slot_wr] <= aligned;
      slot_token[slot_wr]    <= arrive_token;
    end
  end

  assign head_valid    = (slot_count != '0);
  assign head_token    = slot_token[slot_rd];
  assign head_operands = slot_operands[slot_rd];

endmodule
