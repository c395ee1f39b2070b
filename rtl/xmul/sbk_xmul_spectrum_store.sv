// =============================================================================
// sbk_xmul_spectrum_store.sv : signal and code spectra with maxima
// =============================================================================

module sbk_xmul_spectrum_store
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // FFT output side, one beat in stored order
  input logic                   wr_en,
  input sbk_spec_e              wr_target,
  input logic      [BEAT_W-1:0] wr_beat,
  input sbk_cplx_t [ LANES-1:0] wr_data,
  input logic                   wr_first,
  input logic                   wr_last,
  input logic      [ EXP_W-1:0] wr_exponent,

  // completed spectra
  output logic [3:0]            written,
  output logic [3:0][EXP_W-1:0] exponent,
  output logic [3:0][ BL_W-1:0] max_length,

  // product reads in natural order, three cycles
  input  logic                   rd_en,
  input  logic                   rd_signal,
  input  logic                   rd_pilot,
  input  logic      [BEAT_W-1:0] rd_beat,
  output sbk_cplx_t [ LANES-1:0] rd_signal_data,
  output sbk_cplx_t [ LANES-1:0] rd_code_data
);

  localparam int SPECTRA = 4;

  typedef logic [MAX_W-1:0] magnitude_t;

  logic       [     BEAT_W-1:0]                        rd_reversed;
  logic       [BANK_ADDR_W-1:0]                        rd_addr;
  logic       [            1:0]                        rd_lane;
  logic       [            1:0]                        rd_lane_d1;
  logic       [            1:0]                        rd_lane_d2;
  logic       [BANK_ADDR_W-1:0]                        wr_addr;
  logic       [            1:0]                        wr_bank;
  logic       [    SPECTRA-1:0][BANKS-1:0]             wr_select_q;
  logic       [BANK_ADDR_W-1:0]                        wr_addr_q;
  sbk_cplx_t  [      LANES-1:0]                        wr_data_q;

  logic       [    SPECTRA-1:0][BANKS-1:0][WORD_W-1:0] bank_data;
  logic       [    SPECTRA-1:0]                        rd_hit;
  logic       [            1:0]                        rd_pick_d1;
  logic       [            1:0]                        rd_pick_d2;

  // maxima pipeline
  logic                                                abs_valid;
  logic                                                abs_first;
  logic                                                abs_last;
  sbk_spec_e                                           abs_target;
  logic       [      EXP_W-1:0]                        abs_exponent;
  magnitude_t [    2*LANES-1:0]                        abs_value;
  logic                                                pair_valid;
  logic                                                pair_first;
  logic                                                pair_last;
  sbk_spec_e                                           pair_target;
  logic       [      EXP_W-1:0]                        pair_exponent;
  magnitude_t [            1:0]                        pair_max;
  magnitude_t                                          running_max;
  logic                                                commit;
  sbk_spec_e                                           commit_target;
  logic       [      EXP_W-1:0]                        commit_exponent;
  logic                                                length_due;
  sbk_spec_e                                           length_target;
  magnitude_t [    SPECTRA-1:0]                        frame_max;

  // ===========================================================================
  // Addressing
  // ===========================================================================

  // Stored position 4c + l holds element bitrev(4c + l). Its top two bits
  // pick the bank, so the four natural-order reads of one cycle hit four
  // banks at one address.
  assign wr_bank = wr_beat[BEAT_W-1-:2];
  assign wr_addr = wr_beat[BANK_ADDR_W-1:0];

  always_comb begin
    for (int b = 0; b < BEAT_W; b++) rd_reversed[b] = rd_beat[BEAT_W-1-b];
  end

  assign rd_addr = rd_reversed[BEAT_W-1:2];

  // The write port is registered, with the bank already decoded, so the
  // write-side logic of the output window ends at a register and each bank
  // sees only a registered select before its address multiplexer. Writes
  // land one cycle later; `written` still follows the last write, as the
  // maxima below take three further cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_select_q <= '0;
    end else begin
      for (int s = 0; s < SPECTRA; s++) begin
        for (int b = 0; b < BANKS; b++) begin
          wr_select_q[s][b] <= wr_en && (wr_target == sbk_spec_e'(s)) && (wr_bank == b[1:0]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    wr_addr_q <= wr_addr;
    wr_data_q <= wr_data;
  end
  assign rd_lane = rd_reversed[1:0];

  always_comb begin
    for (int s = 0; s < SPECTRA; s++) begin
      rd_hit[s] = rd_en && ((s < 2) ? (rd_signal == s[0]) : (rd_pilot == s[0]));
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar s = 0; s < SPECTRA; s++) begin : g_spectrum
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_write;

      assign bank_write = wr_select_q[s][b];

      sbk_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
        .clk  (clk),
        .en   (bank_write || rd_hit[s]),
        .we   (bank_write),
        .addr (bank_write ? wr_addr_q : rd_addr),
        .wdata(wr_data_q),
        .rdata(bank_data[s][b])
      );
    end
  end

  // ===========================================================================
  // Read lane select
  // ===========================================================================

  always_ff @(posedge clk) begin
    rd_lane_d1 <= rd_lane;
    rd_lane_d2 <= rd_lane_d1;
    rd_pick_d1 <= {rd_pilot, rd_signal};
    rd_pick_d2 <= rd_pick_d1;
  end

  // Natural lane l sits in bank bitrev2(l).
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] bank;
      logic [WORD_W-1:0] signal_word;
      logic [WORD_W-1:0] code_word;
      bank        = {l[0], l[1]};
      signal_word = rd_pick_d2[0] ? bank_data[1][bank] : bank_data[0][bank];
      code_word   = rd_pick_d2[1] ? bank_data[3][bank] : bank_data[2][bank];
      rd_signal_data[l] <= signal_word[2*MANT_W*rd_lane_d2+:2*MANT_W];
      rd_code_data[l]   <= code_word[2*MANT_W*rd_lane_d2+:2*MANT_W];
    end
  end

  // ===========================================================================
  // Recorded maxima
  // ===========================================================================

  function automatic magnitude_t magnitude(input logic signed [MANT_W-1:0] value);
    magnitude = value[MANT_W-1] ? magnitude_t'(-value) : magnitude_t'(value);
  endfunction

  function automatic magnitude_t larger(input magnitude_t a, input magnitude_t b);
    larger = (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abs_valid  <= 1'b0;
      pair_valid <= 1'b0;
      commit     <= 1'b0;
      length_due <= 1'b0;
    end else begin
      abs_valid  <= wr_en;
      pair_valid <= abs_valid;
      commit     <= pair_valid && pair_last;
      length_due <= commit;
    end
  end

  always_ff @(posedge clk) begin
    abs_first    <= wr_first;
    abs_last     <= wr_last;
    abs_target   <= wr_target;
    abs_exponent <= wr_exponent;
    for (int l = 0; l < LANES; l++) begin
      abs_value[2*l]   <= magnitude(wr_data[l].re);
      abs_value[2*l+1] <= magnitude(wr_data[l].im);
    end
  end

  always_ff @(posedge clk) begin
    pair_first    <= abs_first;
    pair_last     <= abs_last;
    pair_target   <= abs_target;
    pair_exponent <= abs_exponent;
    pair_max[0]   <= larger(larger(abs_value[0], abs_value[1]), larger(abs_value[2], abs_value[3]));
    pair_max[1]   <= larger(larger(abs_value[4], abs_value[5]), larger(abs_value[6], abs_value[7]));
  end

  always_ff @(posedge clk) begin
    if (pair_valid) begin
      running_max <= pair_first ? larger(pair_max[0], pair_max[1]) :
          larger(running_max, larger(pair_max[0], pair_max[1]));
    end
    commit_target   <= pair_target;
    commit_exponent <= pair_exponent;
    length_target   <= commit_target;
  end

  // ===========================================================================
  // Per-spectrum results
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (commit) begin
      frame_max[commit_target] <= running_max;
      exponent[commit_target]  <= commit_exponent;
    end
    if (length_due) max_length[length_target] <= bit_length(frame_max[length_target]);
  end

  always_comb begin
    written = '0;
    if (length_due) written[length_target] = 1'b1;
  end

endmodule
