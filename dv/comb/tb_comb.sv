// =============================================================================
// tb_comb.sv : combiner unit testbench against the transaction model
// =============================================================================

`timescale 1ns/1ps

module tb_comb;
  import sbk_pkg::*;

  // ===========================================================================
  // Transaction model
  // ===========================================================================

  import "DPI-C" function void         sbk_model_init(int log2_n);
  import "DPI-C" function void         sbk_model_comb_setup(int mode, int k, int data_len, int pilot_len);
  import "DPI-C" function void         sbk_model_comb_chip(int pilot, int index, int bit_value);
  import "DPI-C" function void         sbk_model_comb_operand(int plane, int exponent, int re, int im);
  import "DPI-C" function void         sbk_model_comb_eval();
  import "DPI-C" function int unsigned sbk_model_comb_stat();
  import "DPI-C" function int unsigned sbk_model_comb_combination();
  import "DPI-C" function int unsigned sbk_model_comb_hypotheses();
  import "DPI-C" function int unsigned sbk_model_comb_accesses();

  localparam int    WATCHDOG    = 200000;
  localparam int    MANT_LIMIT  = 131071;
  localparam int    RATE_TARGET = 12;
  localparam string NH10        = "0000110101";
  localparam string NH20        = "00000100110101001110";

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #0.833 clk = ~clk;

  sbk_plane_if  planes ();
  sbk_result_if results ();
  sbk_kill_if   kill ();

  sbk_comb dut (
    .clk    (clk),
    .rst_n  (rst_n),
    .planes (planes),
    .results(results),
    .kill   (kill)
  );

  // ===========================================================================
  // Run settings
  // ===========================================================================

  int stall_percent = 25;
  int gap_percent   = 10;
  int rate_run      = 0;
  string case_group = "all";   // all, l5, directed, modes or limits
  int reset_item    = -1;
  int errors        = 0;
  longint cycle     = 0;
  longint progress  = 0;

  always @(posedge clk) begin
    cycle++;
    if (planes.wr_ready && |planes.wr_valid || results.valid && results.ready) progress = cycle;
    if (rst_n && cycle - progress > WATCHDOG) $fatal(1, "no write or result for %0d cycles", WATCHDOG);
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $error("%s", message);
  endfunction

  // ===========================================================================
  // Float conversion, written from the datapath specification
  // ===========================================================================

  function automatic logic [31:0] to_float(longint unsigned value, int exponent);
    int length = 0;
    longint unsigned mantissa;
    int biased;
    if (value == 0) return 32'd0;
    for (int b = 0; b < 64; b++) if (value[b]) length = b + 1;
    mantissa = (length >= 24) ? (value >> (length - 24)) : (value << (24 - length));
    biased = exponent + length - 24 + 64;
    if (biased > 255) return 32'hFFFF_FFFF;
    if (biased < 1) return 32'd0;
    return {biased[7:0], mantissa[23:0]};
  endfunction

  // ===========================================================================
  // Cover points
  // ===========================================================================

  covergroup bin_cover with function sample(int mode, int k, int log2_w, int spread, bit wraps);
    bin_mode : coverpoint mode {
      bins dual  = {MODE_DUAL};
      bins pilot = {MODE_PILOT};
    }
    blocks   : coverpoint k {
      bins one    = {1};
      bins few    = {[2:4]};
      bins many   = {[5:9]};
      bins ten    = {10};
      bins longer = {[11:19]};
      bins twenty = {20};
    }
    window   : coverpoint log2_w {
      bins smallest = {LOG2_W_MIN};
      bins middle   = {[LOG2_W_MIN + 1:LOG2_W_MAX - 1]};
      bins largest  = {LOG2_W_MAX};
    }
    shift    : coverpoint spread {
      bins aligned = {0};
      bins partial = {[1:19]};
      bins capped  = {[20:127]};
    }
    wrapped  : coverpoint wraps;
    mode_blocks : cross bin_mode, blocks;
  endgroup

  covergroup planted_cover with function sample(int mode, bit minority_plus, bit crosses);
    planted_mode : coverpoint mode {
      bins dual  = {MODE_DUAL};
      bins pilot = {MODE_PILOT};
    }
    minority     : coverpoint minority_plus;
    boundary     : coverpoint crosses;
    mode_minority : cross planted_mode, minority;
  endgroup

  covergroup mode_cover with function sample(int mode, int k, bit channel, int nd);
    single_mode : coverpoint mode {
      bins data       = {MODE_DATA};
      bins exhaustive = {MODE_EXHAUSTIVE};
    }
    blocks      : coverpoint k {
      bins one    = {1};
      bins four   = {4};
      bins ten    = {10};
      bins twenty = {20};
    }
    data_length : coverpoint nd iff (mode == MODE_DATA) {
      bins e5b = {4};
      bins l5  = {10};
      bins e5a = {20};
    }
    pilot_channel : coverpoint channel iff (mode == MODE_EXHAUSTIVE);
  endgroup

  bin_cover     bins_seen = new();
  planted_cover planted_seen = new();
  mode_cover    modes_seen = new();

  // ===========================================================================
  // One bin or noise pass
  // ===========================================================================

  class comb_bin;
    int        seq;
    string     name;
    sbk_tag_t  tag;
    bit        new_job;
    sbk_mode_e mode;
    bit        channel;         // exhaustive mode, 1 = pilot
    int        k;
    int        log2_w;
    int        w0;
    int        nd;
    int        np;
    int        data_chip[];     // +1 or -1
    int        pilot_chip[];
    int        exponent[PLANES];
    int        op_re[PLANES][];
    int        op_im[PLANES][];
    bit        overflow;
    int        formula_checked;
    int        kill_at = -1;    // final-plane write that the kill pulse precedes
    int        reset_at = -1;   // final-plane write that a reset precedes
    bit        rate_checked = 1'b1;
    int        plane_order[$];

    // write order, one entry a write
    int        order_lag[$];
    int        order_index[$];
    int        order_port[$];
    int        order_beat[$];

    // expected results
    int          expect_phase[$];
    logic [31:0] expect_stat[$];
    logic [31:0] expect_comb[$];
    longint      expect_hypotheses;
    longint      expect_accesses;
    logic [31:0] expect_noise;

    // planted coherent sums, by window index
    int          planted_index[$];
    logic [31:0] planted_stat[$];
    logic [31:0] planted_comb[$];
    bit          planted_unique[$];
    int          planted_minority_plus;

    function int window();
      return tag.noise ? NP : (1 << log2_w);
    endfunction

    function int final_plane();
      return plane_order[$];
    endfunction

    function void set_codes(string data_text, string pilot_text);
      nd = data_text.len();
      np = pilot_text.len();
      data_chip = new[nd];
      pilot_chip = new[np];
      for (int i = 0; i < nd; i++) data_chip[i] = (data_text[i] == "1") ? -1 : 1;
      for (int i = 0; i < np; i++) pilot_chip[i] = (pilot_text[i] == "1") ? -1 : 1;
    endfunction

    function void random_codes(int data_len, int pilot_len);
      nd = data_len;
      np = pilot_len;
      data_chip = new[nd];
      pilot_chip = new[np];
      foreach (data_chip[i]) data_chip[i] = $urandom_range(0, 1) ? -1 : 1;
      foreach (pilot_chip[i]) pilot_chip[i] = $urandom_range(0, 1) ? -1 : 1;
    endfunction

    function sbk_bin_hdr_t header();
      sbk_bin_hdr_t hdr = '0;
      hdr.tag = tag;
      hdr.mode = mode;
      hdr.channel = (mode == MODE_PILOT) || (mode == MODE_EXHAUSTIVE && channel);
      hdr.k = K_W'(k);
      hdr.log2_w = 4'(log2_w);
      hdr.w0 = PHASE_W'(w0);
      hdr.data_len = SEC_LEN_W'(nd);
      hdr.pilot_len = SEC_LEN_W'(np);
      for (int i = 0; i < nd; i++) hdr.data_code[i] = (data_chip[i] < 0);
      for (int i = 0; i < np; i++) hdr.pilot_code[i] = (pilot_chip[i] < 0);
      for (int p = 0; p < PLANES; p++) hdr.plane_exp[p] = EXP_W'(exponent[p]);
      return hdr;
    endfunction

    // kept lags of FFT lanes 0 and 2, in FFT output order
    function void build_order();
      int count = window();
      order_lag.delete();
      order_index.delete();
      order_port.delete();
      order_beat.delete();
      for (int position = 0; position < N; position += 2) begin
        int lag = int'(bitrev(LOG2_N'(position)));
        int index;
        if (lag >= NP) continue;
        index = tag.noise ? lag : (lag - w0 + NP) % NP;
        if (index >= count) continue;
        order_lag.push_back(lag);
        order_index.push_back(index);
        order_port.push_back((position % 4) / 2);
        order_beat.push_back(position / 4);
      end
    endfunction

    function void planes_used();
      plane_order.delete();
      if (tag.noise) begin
        plane_order.push_back(0);
        return;
      end
      for (int b = 0; b < k; b++) begin
        plane_order.push_back(b);
        if (mode == MODE_DUAL) plane_order.push_back(10 + b);
      end
    endfunction

    function void allocate();
      planes_used();
      build_order();
      foreach (plane_order[i]) begin
        op_re[plane_order[i]] = new[window()];
        op_im[plane_order[i]] = new[window()];
      end
    endfunction

    // random operands of up to 2^bits - 1 in magnitude
    function void fill_random(int bits);
      foreach (plane_order[i]) begin
        int p = plane_order[i];
        int limit = (bits >= 18) ? MANT_LIMIT : ((1 << bits) - 1);
        for (int j = 0; j < window(); j++) begin
          op_re[p][j] = $urandom_range(0, 2 * limit) - limit;
          op_im[p][j] = $urandom_range(0, 2 * limit) - limit;
        end
      end
    endfunction

    function int top_exponent();
      int top = exponent[plane_order[0]];
      foreach (plane_order[i]) if (exponent[plane_order[i]] > top) top = exponent[plane_order[i]];
      return top;
    endfunction

    function int window_minus(int q);
      int minus = 0;
      for (int b = 0; b < k; b++) minus += (pilot_chip[(q + b) % np] < 0);
      return minus;
    endfunction

    // the pilot window at q appears at no other alignment, with either sign
    function bit window_unique(int q);
      for (int other = 0; other < np; other++) begin
        bit same = 1'b1;
        bit opposite = 1'b1;
        if (other == q) continue;
        for (int b = 0; b < k; b++) begin
          if (pilot_chip[(other + b) % np] != pilot_chip[(q + b) % np]) same = 1'b0;
          if (pilot_chip[(other + b) % np] == pilot_chip[(q + b) % np]) opposite = 1'b0;
        end
        if (same || opposite) return 1'b0;
      end
      return 1'b1;
    endfunction

    // operands that add up coherently under hypothesis (q, a, b). In data
    // mode q is the data alignment and b the sign after the boundary, and in
    // exhaustive mode q is the sign pattern h.
    function void plant(int index, int q, int sign_a, int sign_b, int amp_re, int amp_im);
      int top = top_exponent();
      int d = q % nd;
      bit crosses = (mode == MODE_DUAL || mode == MODE_DATA) && (d + k - 1 >= nd);
      int pilot_base = (mode == MODE_DUAL) ? 10 : 0;
      longint sum_re;
      longint sum_im;
      int blocks;
      bit alone;
      logic [31:0] combination;

      if (!crosses) sign_b = sign_a;
      if (mode == MODE_DATA) sign_a = 1;
      for (int b = 0; b < k; b++) begin
        int shift;
        int chip;
        case (mode)
          MODE_EXHAUSTIVE: chip = (b > 0 && q[b-1]) ? -1 : 1;
          MODE_DATA:       chip = (d + b < nd) ? data_chip[d + b] : data_chip[d + b - nd] * sign_b;
          default:         chip = pilot_chip[(q + b) % np];
        endcase
        shift = top - exponent[pilot_base + b];
        op_re[pilot_base + b][index] = (chip * amp_re) <<< shift;
        op_im[pilot_base + b][index] = (chip * amp_im) <<< shift;
        if (mode == MODE_DUAL) begin
          int data = (d + b < nd) ? data_chip[d + b] * sign_a : data_chip[d + b - nd] * sign_b;
          shift = top - exponent[b];
          op_re[b][index] = (data * amp_re) <<< shift;
          op_im[b][index] = (data * amp_im) <<< shift;
        end
      end

      case (mode)
        MODE_EXHAUSTIVE: begin
          combination = 32'(q);
          alone = 1'b1;
        end
        MODE_DATA: begin
          combination = 32'(d) | ((sign_b < 0) ? 32'h2_0000 : 0);
          alone = data_unique(d, sign_b);
        end
        default: begin
          combination = 32'(q) | ((mode == MODE_DUAL && sign_a < 0) ? 32'h1_0000 : 0) |
                        ((mode == MODE_DUAL && sign_b < 0) ? 32'h2_0000 : 0);
          alone = window_unique(q);
        end
      endcase

      blocks = (mode == MODE_DUAL) ? 2 * k : k;
      sum_re = longint'(blocks) * amp_re;
      sum_im = longint'(blocks) * amp_im;
      planted_index.push_back(index);
      planted_stat.push_back(to_float(longint'(sum_re * sum_re + sum_im * sum_im), 2 * top));
      planted_comb.push_back(combination);
      planted_unique.push_back(alone);
      if (mode == MODE_DUAL || mode == MODE_PILOT) begin
        if (2 * window_minus(q) > k) planted_minority_plus++;
        planted_seen.sample(int'(mode), 2 * window_minus(q) > k, crosses);
      end
    endfunction

    // data chips of alignment d with sign b after the boundary, over K blocks
    function int data_pattern(int d, int sign_b, int b);
      return (d + b < nd) ? data_chip[d + b] : data_chip[d + b - nd] * sign_b;
    endfunction

    // no other data hypothesis carries the same chips, with either sign
    function bit data_unique(int d, int sign_b);
      for (int other = 0; other < nd; other++) begin
        for (int sign = 1; sign >= -1; sign -= 2) begin
          bit same = 1'b1;
          bit opposite = 1'b1;
          if (sign < 0 && other + k - 1 < nd) continue;
          if (other == d && sign == sign_b) continue;
          for (int b = 0; b < k; b++) begin
            if (data_pattern(other, sign, b) != data_pattern(d, sign_b, b)) same = 1'b0;
            if (data_pattern(other, sign, b) == data_pattern(d, sign_b, b)) opposite = 1'b0;
          end
          if (same || opposite) return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // hypotheses and accesses per phase from the documents' formulas
    function void formula_counts(output longint hypotheses, output longint accesses);
      int minority = 0;
      for (int q = 0; q < np; q++) begin
        int minus = window_minus(q);
        minority += (minus < k - minus) ? minus : k - minus;
      end
      case (mode)
        MODE_DUAL: begin
          hypotheses = 2 * (np / nd) * (nd + k - 1);
          accesses = k + minority + nd * k;
        end
        MODE_PILOT: begin
          hypotheses = np;
          accesses = k + minority;
        end
        MODE_DATA: begin
          hypotheses = nd + k - 1;
          accesses = nd * k;
        end
        default: begin
          hypotheses = longint'(1) << (k - 1);
          accesses = k;
        end
      endcase
    endfunction

    // model prediction of every phase, in FFT output order
    function void predict();
      int top;
      expect_phase.delete();
      expect_stat.delete();
      expect_comb.delete();
      expect_hypotheses = 0;
      expect_accesses = 0;

      if (tag.noise) begin
        longint unsigned sum;
        sum = 0;
        for (int n = 0; n < NP; n++) begin
          longint power;
          power = longint'(op_re[0][n]) * longint'(op_re[0][n]) +
                  longint'(op_im[0][n]) * longint'(op_im[0][n]);
          sum += longint'(power);
        end
        expect_noise = to_float(sum, 2 * exponent[0] - LOG2_NP);
        return;
      end

      sbk_model_comb_setup(int'(mode), k, nd, np);
      for (int i = 0; i < nd; i++) sbk_model_comb_chip(0, i, data_chip[i] < 0);
      for (int i = 0; i < np; i++) sbk_model_comb_chip(1, i, pilot_chip[i] < 0);
      foreach (order_index[w]) begin
        int j = order_index[w];
        if (order_lag[w] != ((w0 + j) % NP)) $fatal(1, "window order is inconsistent");
        foreach (plane_order[i]) begin
          int p = plane_order[i];
          sbk_model_comb_operand(p, exponent[p], op_re[p][j], op_im[p][j]);
        end
        sbk_model_comb_eval();
        expect_phase.push_back(order_lag[w]);
        expect_stat.push_back(sbk_model_comb_stat());
        expect_comb.push_back(sbk_model_comb_combination());
        expect_hypotheses += sbk_model_comb_hypotheses();
        expect_accesses += sbk_model_comb_accesses();
      end
      begin
        longint hypotheses;
        longint accesses;
        formula_counts(hypotheses, accesses);
        if (expect_hypotheses != hypotheses * window() || expect_accesses != accesses * window()) begin
          fail($sformatf("%s: model counts %0d hypotheses and %0d accesses, formulas give %0d and %0d per phase",
                         name, expect_hypotheses, expect_accesses, hypotheses, accesses));
        end
        formula_checked++;
      end
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  class comb_scoreboard;
    comb_bin pending[$];
    int      done_count;
    int      phase_count;
    int      planted_checked;
    int      planted_combination_checked;
    int      noise_ends;
    bit      noise_end_allowed;
    int      operands_shown;
    int      killed_results;
    int      lost;
    sbk_tag_t killed_tags[$];

    // the killed bin is dropped, so its results are neither expected nor checked
    function void kill_bin(comb_bin item);
      foreach (pending[i]) begin
        if (pending[i] == item) begin
          if (i != 0) fail($sformatf("%s: killed behind an open bin", item.name));
          pending.delete(i);
          phase_count = 0;
          done_count++;
          break;
        end
      end
      killed_tags.push_back(item.tag);
    endfunction

    // a reset ends every open bin without results
    function void flush(int seq);
      lost += pending.size();
      pending.delete();
      phase_count = 0;
      done_count = seq + 1;
    endfunction

    function bit is_killed(sbk_tag_t tag);
      foreach (killed_tags[i]) if (killed_tags[i] == tag) return 1'b1;
      return 1'b0;
    endfunction
    longint  first_result_cycle[int];
    longint  last_result_cycle[int];

    function void expect_bin(comb_bin item);
      pending.push_back(item);
    endfunction

    function bit is_done(int seq);
      return done_count > seq;
    endfunction

    function void take(sbk_result_t result);
      comb_bin item;
      if (is_killed(result.tag)) begin
        killed_results++;
        return;
      end
      if (result.kind == RESULT_BIN_END && result.tag.noise && noise_end_allowed) begin
        noise_end_allowed = 1'b0;
        noise_ends++;
        if (result.overflow !== 1'b0) fail("noise-pass bin end carries overflow");
        return;
      end
      if (pending.size() == 0) begin
        fail($sformatf("result kind %0d with no bin outstanding", result.kind));
        return;
      end
      item = pending[0];
      if (result.tag !== item.tag) begin
        fail($sformatf("%s: result tag %h, expected %h", item.name, result.tag, item.tag));
      end

      if (item.tag.noise) begin
        if (result.kind == RESULT_BIN_END) begin
          noise_ends++;
          if (result.overflow !== 1'b0) fail("noise-pass bin end carries overflow");
          return;
        end
        if (result.kind !== RESULT_NOISE) begin
          fail($sformatf("%s: result kind %0d, expected the noise mean", item.name, result.kind));
        end else if (result.stat !== item.expect_noise) begin
          fail($sformatf("%s: noise mean %h, expected %h", item.name, result.stat, item.expect_noise));
        end
        noise_end_allowed = 1'b1;
        finish_item();
        return;
      end

      if (phase_count < item.expect_stat.size()) begin
        int i = phase_count;
        if (i == 0) first_result_cycle[item.seq] = cycle;
        last_result_cycle[item.seq] = cycle;
        if (result.kind !== RESULT_PHASE) begin
          fail($sformatf("%s: result %0d has kind %0d, expected a phase", item.name, i, result.kind));
        end else if (result.phase !== PHASE_W'(item.expect_phase[i]) ||
                     result.stat !== item.expect_stat[i] ||
                     result.combination !== item.expect_comb[i]) begin
          fail($sformatf("%s: phase result %0d: got phase %0d stat %h combination %h, expected phase %0d stat %h combination %h",
                         item.name, i, result.phase, result.stat, result.combination,
                         item.expect_phase[i], item.expect_stat[i], item.expect_comb[i]));
          if (operands_shown < 4) show_operands(item, i);
        end
        check_planted(item, i, result);
        phase_count++;
        return;
      end

      if (result.kind !== RESULT_BIN_END) begin
        fail($sformatf("%s: result kind %0d, expected the bin end", item.name, result.kind));
      end else if (result.overflow !== item.overflow ||
                   result.hypotheses !== 32'(item.expect_hypotheses) ||
                   result.accesses !== 32'(item.expect_accesses)) begin
        fail($sformatf("%s: bin end overflow %b hypotheses %0d accesses %0d, expected %b %0d %0d",
                       item.name, result.overflow, result.hypotheses, result.accesses,
                       item.overflow, item.expect_hypotheses, item.expect_accesses));
      end
      finish_item();
    endfunction

    // operands of the first wrong phases, for reproducing them in the model
    function void show_operands(comb_bin item, int i);
      int j = (item.expect_phase[i] - item.w0 + NP) % NP;
      string chips = "";
      operands_shown++;
      $display("wrong phase: mode %0d K %0d N_d %0d N_p %0d window index %0d", item.mode,
               item.k, item.nd, item.np, j);
      foreach (item.data_chip[c]) chips = {chips, item.data_chip[c] < 0 ? "1" : "0"};
      $display("  data code  %s", chips);
      chips = "";
      foreach (item.pilot_chip[c]) chips = {chips, item.pilot_chip[c] < 0 ? "1" : "0"};
      $display("  pilot code %s", chips);
      foreach (item.plane_order[o]) begin
        int p = item.plane_order[o];
        $display("  plane %2d exponent %0d operand (%0d, %0d)", p, item.exponent[p],
                 item.op_re[p][j], item.op_im[p][j]);
      end
    endfunction

    // the correct combination's statistic equals the coherent sum
    function void check_planted(comb_bin item, int i, sbk_result_t result);
      int j = (item.expect_phase[i] - item.w0 + NP) % NP;
      foreach (item.planted_index[p]) begin
        if (item.planted_index[p] != j) continue;
        planted_checked++;
        if (result.stat !== item.planted_stat[p]) begin
          fail($sformatf("%s: window index %0d: statistic %h, coherent sum %h", item.name, j,
                         result.stat, item.planted_stat[p]));
        end
        if (item.planted_unique[p]) begin
          planted_combination_checked++;
          if (result.combination !== item.planted_comb[p]) begin
            fail($sformatf("%s: window index %0d: combination %h, planted %h", item.name, j,
                           result.combination, item.planted_comb[p]));
          end
        end
      end
    endfunction

    function void finish_item();
      comb_bin item = pending[0];
      if (!item.tag.noise) begin
        int lowest = item.exponent[item.plane_order[0]];
        foreach (item.plane_order[i]) begin
          if (item.exponent[item.plane_order[i]] < lowest) lowest = item.exponent[item.plane_order[i]];
        end
        if (item.mode == MODE_DATA || item.mode == MODE_EXHAUSTIVE) begin
          modes_seen.sample(int'(item.mode), item.k, item.channel, item.nd);
        end else begin
          bins_seen.sample(int'(item.mode), item.k, item.log2_w, item.top_exponent() - lowest,
                           item.w0 + item.window() > NP);
        end
      end
      void'(pending.pop_front());
      phase_count = 0;
      done_count++;
    endfunction
  endclass

  // ===========================================================================
  // Sequencer side of the plane interface
  // ===========================================================================

  class plane_driver;
    virtual sbk_plane_if bus;
    comb_scoreboard      board;
    bit                  full_speed;

    function new(virtual sbk_plane_if bus, comb_scoreboard board);
      this.bus = bus;
      this.board = board;
    endfunction

    task idle();
      bus.hdr_valid <= 1'b0;
      bus.wr_valid <= '0;
      bus.wr_final <= '0;
      bus.end_valid <= 1'b0;
      bus.end_overflow <= 1'b0;
      bus.end_killed <= 1'b0;
    endtask

    task wait_read_all(comb_bin item);
      int waited = 0;
      while (!bus.read_all) begin
        @(posedge clk);
        if (++waited == WATCHDOG) fail($sformatf("%s: read_all stayed low", item.name));
      end
    endtask

    // write number i waits until the previous bin has read i + 1 phases
    task wait_interlock(comb_bin item, int i);
      int waited = 0;
      if (item.new_job || item.tag.noise) return;
      while (!(board.is_done(item.seq - 2) &&
               (board.is_done(item.seq - 1) || bus.read_all || int'(bus.read_count) > i))) begin
        @(posedge clk);
        if (++waited == WATCHDOG) begin
          fail($sformatf("%s: write %0d waited %0d cycles on the interlock", item.name, i, waited));
          return;
        end
      end
    endtask

    // no port may accept a transfer while the combiner is in reset
    task reset_in_traffic(comb_bin item);
      rst_n <= 1'b0;
      idle();
      @(posedge clk);
      board.flush(item.seq);
      repeat (8) begin
        @(posedge clk);
        if (bus.hdr_ready !== 1'b0 || bus.wr_ready !== 1'b0 || bus.end_ready !== 1'b0) begin
          fail($sformatf("ready high during reset: header %b write %b end %b", bus.hdr_ready,
                         bus.wr_ready, bus.end_ready));
        end
      end
      rst_n <= 1'b1;
    endtask

    task pulse_kill(comb_bin item);
      kill.valid <= 1'b1;
      kill.tag <= item.tag;
      kill.whole_job <= 1'b0;
      @(posedge clk);
      kill.valid <= 1'b0;
      board.kill_bin(item);
    endtask

    task send_header(comb_bin item);
      bus.hdr_valid <= 1'b1;
      bus.hdr <= item.header();
      do @(posedge clk); while (!bus.hdr_ready);
      bus.hdr_valid <= 1'b0;
    endtask

    task send_plane(comb_bin item, int plane);
      int w = 0;
      bit last_plane = (plane == item.final_plane());
      while (w < item.order_lag.size()) begin
        int first = w;
        int count = 1;
        logic [1:0] valid = '0;
        sbk_cplx_t [1:0] data;
        logic [1:0][PHASE_W-1:0] index;

        if (last_plane && item.kill_at >= 0 && w >= item.kill_at) begin
          pulse_kill(item);
          return;
        end
        if (last_plane && item.reset_at >= 0 && w >= item.reset_at) begin
          reset_in_traffic(item);
          return;
        end

        if (w + 1 < item.order_lag.size() && item.order_beat[w + 1] == item.order_beat[w]) count = 2;
        wait_interlock(item, first + count - 1);

        data = '0;
        index = '0;
        for (int c = 0; c < count; c++) begin
          int port = item.order_port[first + c];
          int j = item.order_index[first + c];
          valid[port] = 1'b1;
          index[port] = PHASE_W'(j);
          data[port].re = MANT_W'(item.op_re[plane][j]);
          data[port].im = MANT_W'(item.op_im[plane][j]);
        end
        bus.wr_valid <= valid;
        bus.wr_plane <= {PLANE_IDX_W'(plane), PLANE_IDX_W'(plane)};
        bus.wr_index <= index;
        bus.wr_data <= data;
        bus.wr_final <= last_plane ? valid : 2'b00;
        do @(posedge clk); while (!bus.wr_ready);
        bus.wr_valid <= '0;
        bus.wr_final <= '0;
        w += count;

        if (!full_speed && $urandom_range(0, 99) < gap_percent) repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    endtask

    task send_bin(comb_bin item);
      board.expect_bin(item);
      if (item.new_job || item.tag.noise) wait_read_all(item);
      foreach (item.plane_order[i]) begin
        int plane = item.plane_order[i];
        if (plane == item.final_plane()) send_header(item);
        send_plane(item, plane);
      end
      if (item.reset_at >= 0) return;
      bus.end_valid <= 1'b1;
      bus.end_tag <= item.tag;
      bus.end_overflow <= item.overflow;
      bus.end_killed <= (item.kill_at >= 0);
      do @(posedge clk); while (!bus.end_ready);
      bus.end_valid <= 1'b0;
    endtask
  endclass

  // ===========================================================================
  // Result monitor
  // ===========================================================================

  class result_monitor;
    virtual sbk_result_if bus;
    comb_scoreboard       board;

    function new(virtual sbk_result_if bus, comb_scoreboard board);
      this.bus = bus;
      this.board = board;
    endfunction

    task run();
      forever begin
        @(posedge clk);
        if (rst_n && bus.valid && bus.ready) board.take(bus.result);
      end
    endtask
  endclass

  // ===========================================================================
  // Result backpressure
  // ===========================================================================

  initial begin
    results.ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rate_run != 0) results.ready <= 1'b1;
      else if ($urandom_range(0, 999) < 2) begin
        results.ready <= 1'b0;
        repeat ($urandom_range(20, 200)) @(posedge clk);
      end else begin
        results.ready <= ($urandom_range(0, 99) >= stall_percent);
      end
    end
  end

  // ===========================================================================
  // Stream rules
  // ===========================================================================

  property result_held;
    @(posedge clk) disable iff (!rst_n)
      results.valid && !results.ready |=> results.valid && $stable(results.result);
  endproperty

  assert property (result_held)
    else $error("result changed while stalled");

  // ===========================================================================
  // Cases
  // ===========================================================================

  comb_scoreboard board;
  plane_driver    driver;
  result_monitor  monitor;
  comb_bin        items[$];
  int             next_seq;

  function automatic int pick_log2_w(int low);
    return $urandom_range(low, LOG2_W_MAX);
  endfunction

  function automatic comb_bin new_item(string name, int ctx, int job, int bin, bit noise);
    comb_bin item = new();
    item.seq = next_seq++;
    item.name = $sformatf("%s (ctx %0d job %0d bin %0d%s)", name, ctx, job, bin, noise ? " noise" : "");
    item.tag.ctx = CTX_W'(ctx);
    item.tag.job = JOB_W'(job);
    item.tag.bin = BIN_W'(bin);
    item.tag.noise = noise;
    item.tag.seq = SLOT_SEQ_W'(item.seq);
    item.new_job = 1'b0;
    foreach (item.exponent[p]) item.exponent[p] = 0;
    items.push_back(item);
    return item;
  endfunction

  function automatic void set_exponents(comb_bin item, int base, int spread);
    foreach (item.exponent[p]) item.exponent[p] = base - int'($urandom_range(0, spread));
  endfunction

  function automatic comb_bin noise_pass(int ctx, int job, int exponent);
    comb_bin item = new_item("noise pass", ctx, job, 0, 1'b1);
    item.mode = MODE_DUAL;
    item.k = 1;
    item.log2_w = LOG2_W_MIN;
    item.w0 = 0;
    item.set_codes("1", "1");
    item.new_job = 1'b1;
    item.exponent[0] = exponent;
    item.allocate();
    item.fill_random($urandom_range(10, 18));
    return item;
  endfunction

  // one dual bin of a job
  function automatic comb_bin dual_bin(string name, int ctx, int job, int bin, int k, int log2_w,
                                       int w0);
    return single_bin(name, ctx, job, bin, MODE_DUAL, k, log2_w, w0);
  endfunction

  function automatic void plant_some(comb_bin item, int plants, int bits);
    int used[int];
    for (int i = 0; i < plants; i++) begin
      int j;
      do j = $urandom_range(0, item.window() - 1); while (used.exists(j));
      used[j] = 1;
      item.plant(j, $urandom_range(0, item.np - 1), $urandom_range(0, 1) ? -1 : 1,
                 $urandom_range(0, 1) ? -1 : 1,
                 int'($urandom_range(0, 2 << bits)) - (1 << bits),
                 int'($urandom_range(0, 2 << bits)) - (1 << bits));
    end
  endfunction

  // every pilot alignment once, at window index q
  function automatic void plant_every_alignment(comb_bin item, int bits);
    for (int q = 0; q < item.np; q++) begin
      item.plant(q, q, $urandom_range(0, 1) ? -1 : 1, $urandom_range(0, 1) ? -1 : 1,
                 int'($urandom_range(1, 1 << bits)), int'($urandom_range(0, 2 << bits)) - (1 << bits));
    end
  endfunction

  function automatic string random_code_text(int length);
    string text = "";
    for (int i = 0; i < length; i++) text = {text, $urandom_range(0, 1) ? "1" : "0"};
    return text;
  endfunction

  function automatic void build_cases();
    comb_bin item;
    int job = 0;
    int k;
    int log2_w;
    int w0;
    string e5a_pilot;
    string e5a_data;

    // dual L5 at K = 10: noise pass, then three bins with different exponents
    void'(noise_pass(0, job, 40));
    log2_w = pick_log2_w(LOG2_W_MIN);
    w0 = $urandom_range(0, NP - 1);
    for (int b = 0; b < 3; b++) begin
      item = dual_bin("dual L5 K=10", 0, job, b, 10, log2_w, w0);
      item.set_codes(NH10, NH20);
      item.new_job = (b == 0);
      set_exponents(item, 30 + 7 * b, 3);
      item.fill_random(12);
      plant_some(item, 8, 10);
      item.overflow = (b == 1);
    end
    job++;

    // L5 pilot at K = 20
    item = new_item("pilot L5 K=20", 1, job, 0, 1'b0);
    item.mode = MODE_PILOT;
    item.k = 20;
    item.log2_w = LOG2_W_MIN;
    item.w0 = $urandom_range(0, NP - 1);
    item.set_codes(NH10, NH20);
    item.new_job = 1'b1;
    item.allocate();
    set_exponents(item, 35, 2);
    item.fill_random(14);
    plant_every_alignment(item, 11);
    job++;

    // every alignment of random E5a-like 100-chip pilot codes
    for (int c = 0; c < 3; c++) begin
      e5a_pilot = random_code_text(100);
      item = new_item("pilot E5a-like", 2, job, 0, 1'b0);
      item.mode = MODE_PILOT;
      item.k = (c == 0) ? 20 : $urandom_range(6, 20);
      item.log2_w = 7 + (LOG2_W_MAX > 7 ? $urandom_range(0, 1) : 0);
      item.w0 = $urandom_range(0, NP - 1);
      item.set_codes("0", e5a_pilot);
      item.new_job = 1'b1;
      item.allocate();
      set_exponents(item, 25, 2);
      item.fill_random(10);
      plant_every_alignment(item, 11);
      job++;
    end

    // dual L5 on every alignment
    item = dual_bin("dual L5 every alignment", 3, job, 0, $urandom_range(2, 10), LOG2_W_MIN,
                    $urandom_range(0, NP - 1));
    item.set_codes(NH10, NH20);
    item.new_job = 1'b1;
    set_exponents(item, 28, 3);
    item.fill_random(9);
    plant_every_alignment(item, 10);
    job++;

    // alignment shift capped at 19, full-scale operands
    item = dual_bin("dual shift cap", 1, job, 0, $urandom_range(3, 10), LOG2_W_MIN,
                    $urandom_range(0, NP - 1));
    item.set_codes(NH10, NH20);
    item.new_job = 1'b1;
    set_exponents(item, 60, 2);
    item.exponent[10] = 30;
    item.exponent[1] = 38;
    item.fill_random(18);
    job++;

    // second noise pass, then a pilot bin
    void'(noise_pass(2, job, 52));
    item = new_item("pilot after noise", 2, job, 0, 1'b0);
    item.mode = MODE_PILOT;
    item.k = $urandom_range(1, 20);
    item.log2_w = pick_log2_w(LOG2_W_MIN);
    item.w0 = $urandom_range(0, NP - 1);
    item.set_codes(NH10, NH20);
    item.new_job = 1'b1;
    item.allocate();
    set_exponents(item, 33, 4);
    item.fill_random(15);
    plant_some(item, 4, 9);
    job++;

    // abort while the final plane fills, then another context must go on
    log2_w = LOG2_W_MAX;
    w0 = $urandom_range(0, NP - 1);
    for (int b = 0; b < 2; b++) begin
      item = dual_bin("dual L5 aborted", 1, job, b, 10, log2_w, w0);
      item.set_codes(NH10, NH20);
      item.new_job = (b == 0);
      set_exponents(item, 40 + b, 3);
      item.fill_random(12);
      if (b == 1) item.kill_at = $urandom_range(item.window() / 4, 3 * item.window() / 4);
    end
    job++;
    item = dual_bin("dual L5 after abort", 0, job, 0, $urandom_range(1, 10), pick_log2_w(LOG2_W_MIN),
                    $urandom_range(0, NP - 1));
    item.set_codes(NH10, NH20);
    item.new_job = 1'b1;
    set_exponents(item, 31, 3);
    item.fill_random(13);
    plant_some(item, 4, 10);
    job++;

    // E5a-like dual codes
    if (case_group == "l5") return;
    directed_cases(job);
    job += 3;
    e5a_data = random_code_text(20);
    e5a_pilot = random_code_text(100);
    k = $urandom_range(4, 10);
    log2_w = pick_log2_w(7);
    w0 = NP - $urandom_range(1, 60);
    for (int b = 0; b < 2; b++) begin
      item = dual_bin("dual E5a-like, window wraps", 3, job, b, k, log2_w, w0);
      item.set_codes(e5a_data, e5a_pilot);
      item.new_job = (b == 0);
      set_exponents(item, 45 - 9 * b, 3);
      item.fill_random(11);
      plant_every_alignment(item, 10);
    end
    job++;

    // short E5a-like dual bins, where equal sums are common and ties decide
    e5a_data = random_code_text(20);
    e5a_pilot = random_code_text(100);
    item = dual_bin("dual E5a-like short", 0, job, 0, $urandom_range(1, 4), 7, $urandom_range(0, NP - 1));
    item.set_codes(e5a_data, e5a_pilot);
    item.new_job = 1'b1;
    set_exponents(item, 36, 3);
    item.fill_random(11);
  endfunction

  // Phases found wrong in random runs, replayed with their own codes and
  // operands after a full-scale bin of a longer job.
  function automatic void directed_cases(int job);
    localparam string DATA_K4  = "01001000011111111001";
    localparam string PILOT_K4 = {"00100111011000101000010100000111101101010111111010111101",
                                  "11111101000001001010001010001110101010011011"};
    localparam string DATA_K3  = "01001110110100001000";
    localparam string PILOT_K3 = {"10101010010011110010110101110000100011010100111011111101",
                                  "10011000100111001111101010100100011100001111"};
    int exponent_k4[8] = '{33, 34, 36, 36, 35, 35, 33, 36};
    int phase_k4[2][8][2] = '{
      '{'{-1299, -28}, '{-637, 1476}, '{234, 254}, '{507, -1578},
        '{-1711, -1431}, '{-251, 212}, '{1771, 134}, '{-63, 1475}},
      '{'{-594, -1528}, '{275, -263}, '{1287, 1171}, '{1020, -868},
        '{-1573, 818}, '{1116, 1576}, '{1469, -1661}, '{-1084, -85}}};
    int exponent_k3[6] = '{33, 33, 36, 36, 35, 36};
    int phase_k3[6][2] = '{'{-1030, 904}, '{-956, 1817}, '{271, 1678},
                           '{517, -431}, '{-33, 2025}, '{-100, -271}};
    comb_bin item;
    int w0 = $urandom_range(0, NP - 1);

    item = dual_bin("dual L5 K=10 full scale", 0, job + 2, 0, 10, LOG2_W_MIN, w0);
    item.set_codes(NH10, NH20);
    item.new_job = 1'b1;
    set_exponents(item, 50, 3);
    item.fill_random(18);

    // K = 4: the best hypotheses are q = 16 and q = 8
    for (int b = 0; b < 2; b++) begin
      item = dual_bin("dual E5a-like directed K=4", 1, job, b, 4, LOG2_W_MIN, w0);
      item.set_codes(DATA_K4, PILOT_K4);
      item.new_job = (b == 0);
      set_exponents(item, 45, 2);
      item.fill_random(11);
      if (b == 0) continue;
      for (int p = 0; p < 4; p++) begin
        item.exponent[p] = exponent_k4[p];
        item.exponent[10 + p] = exponent_k4[4 + p];
      end
      for (int j = 0; j < 2; j++) begin
        for (int p = 0; p < 4; p++) begin
          item.op_re[p][j] = phase_k4[j][p][0];
          item.op_im[p][j] = phase_k4[j][p][1];
          item.op_re[10 + p][j] = phase_k4[j][4 + p][0];
          item.op_im[10 + p][j] = phase_k4[j][4 + p][1];
        end
      end
    end

    // K = 3: six hypotheses share the largest sum, so q = 4 with a = b = -1 wins
    item = dual_bin("dual E5a-like directed K=3", 2, job + 1, 0, 3, LOG2_W_MIN, w0);
    item.set_codes(DATA_K3, PILOT_K3);
    item.new_job = 1'b1;
    set_exponents(item, 36, 3);
    item.fill_random(11);
    for (int p = 0; p < 3; p++) begin
      item.exponent[p] = exponent_k3[p];
      item.exponent[10 + p] = exponent_k3[3 + p];
      item.op_re[p][5] = phase_k3[p][0];
      item.op_im[p][5] = phase_k3[p][1];
      item.op_re[10 + p][5] = phase_k3[3 + p][0];
      item.op_im[10 + p][5] = phase_k3[3 + p][1];
    end
  endfunction

  // one bin of a job in any mode
  function automatic comb_bin single_bin(string name, int ctx, int job, int bin, sbk_mode_e mode,
                                         int k, int log2_w, int w0);
    comb_bin item = new_item(name, ctx, job, bin, 1'b0);
    item.mode = mode;
    item.k = k;
    item.log2_w = log2_w;
    item.w0 = w0;
    item.allocate();
    return item;
  endfunction

  // every data hypothesis once, then random ones
  function automatic void plant_data(comb_bin item, int bits);
    int j = 0;
    for (int d = 0; d < item.nd; d++) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        if (sign < 0 && d + item.k - 1 < item.nd) continue;
        item.plant(j, d, 1, sign, int'($urandom_range(1, 1 << bits)),
                   int'($urandom_range(0, 2 << bits)) - (1 << bits));
        j++;
      end
    end
  endfunction

  // sign patterns 0, all ones and random ones, each at its own window index
  function automatic void plant_patterns(comb_bin item, int plants, int bits);
    int last = (1 << (item.k - 1)) - 1;
    for (int i = 0; i < plants; i++) begin
      int h = (i == 0) ? 0 : (i == 1) ? last : $urandom_range(0, last);
      item.plant(i, h, 1, 1, int'($urandom_range(0, 2 << bits)) - (1 << bits),
                 int'($urandom_range(1, 1 << bits)));
    end
  endfunction

  // data and exhaustive modes at their smallest and largest K, and the pilot
  // mode at K = 20 on a 100-chip code
  function automatic void build_mode_cases();
    comb_bin item;
    int job = 0;
    int data_lengths[3] = '{4, 10, 20};
    int w0;
    int log2_w;

    for (int k = 1; k <= 10; k += 9) begin
      for (int channel = 0; channel < 2; channel++) begin
        log2_w = pick_log2_w(LOG2_W_MIN);
        w0 = $urandom_range(0, NP - 1);
        for (int b = 0; b < 2; b++) begin
          item = single_bin($sformatf("exhaustive K=%0d %s", k, channel ? "pilot" : "data"), job % CTX,
                            job, b, MODE_EXHAUSTIVE, k, log2_w, w0);
          item.channel = 1'(channel);
          item.set_codes("0", "0");
          item.new_job = (b == 0);
          set_exponents(item, 30 + 6 * b, 3);
          item.fill_random(b == 0 ? 17 : 12);
          plant_patterns(item, 16, 10);
        end
        job++;
      end
    end

    foreach (data_lengths[i]) begin
      int nd = data_lengths[i];
      string code = random_code_text(nd);
      for (int k = 1; k <= nd; k += nd - 1) begin
        log2_w = pick_log2_w(LOG2_W_MIN);
        w0 = $urandom_range(0, NP - 1);
        for (int b = 0; b < 2; b++) begin
          item = single_bin($sformatf("data N_d=%0d K=%0d", nd, k), job % CTX, job, b, MODE_DATA,
                            k, log2_w, w0);
          item.set_codes(code, "0");
          item.new_job = (b == 0);
          set_exponents(item, 34 - 5 * b, 3);
          item.fill_random(b == 0 ? 12 : 18);
          plant_data(item, 10);
        end
        job++;
      end
    end

    item = single_bin("pilot 100-chip K=20", job % CTX, job, 0, MODE_PILOT, 20, LOG2_W_MIN + 1,
                      $urandom_range(0, NP - 1));
    item.set_codes("0", random_code_text(100));
    item.new_job = 1'b1;
    set_exponents(item, 27, 2);
    item.fill_random(10);
    plant_every_alignment(item, 11);
  endfunction

  // data and exhaustive bins, compared with the model only
  function automatic void mode_cases();
    comb_bin item;
    int job = 0;
    int data_lengths[7] = '{4, 10, 20, 1, 32, 33, 100};
    int table_k[9] = '{10, 1, 5, 6, 7, 9, 8, 3, 2};

    foreach (data_lengths[c]) begin
      string code = random_code_text(data_lengths[c]);
      int w0 = $urandom_range(0, NP - 1);
      for (int b = 0; b < 2; b++) begin
        int k_max = (data_lengths[c] < K_MAX) ? data_lengths[c] : K_MAX;
        int k = (b == 0) ? k_max : $urandom_range(1, k_max);
        item = single_bin($sformatf("data N_d=%0d K=%0d", data_lengths[c], k), c % 4, job, b,
                          MODE_DATA, k, LOG2_W_MIN, w0);
        item.set_codes(code, "0");
        item.new_job = (b == 0);
        set_exponents(item, 40 - 5 * b, 4);
        item.fill_random(b == 0 ? 18 : 2);
      end
      job++;
    end

    foreach (table_k[c]) begin
      int w0 = $urandom_range(0, NP - 1);
      for (int b = 0; b < 2; b++) begin
        item = single_bin($sformatf("exhaustive K=%0d", table_k[c]), (c + 1) % 4, job, b,
                          MODE_EXHAUSTIVE, table_k[c], LOG2_W_MIN + b, w0);
        item.set_codes("0", "0");
        item.new_job = (b == 0);
        set_exponents(item, 33 + 6 * b, 3);
        item.fill_random(b == 0 ? 18 : 1);
      end
      job++;
    end
  endfunction

  // largest K of each mode over the largest window, for the phase rate
  function automatic void build_mode_rate_cases();
    comb_bin item;
    string e5a_pilot = random_code_text(100);
    string e5a_data = random_code_text(20);
    item = single_bin("rate exhaustive K=10", 0, 0, 0, MODE_EXHAUSTIVE, 10, LOG2_W_MAX, 0);
    item.set_codes("0", "0");
    item = single_bin("rate exhaustive K=10", 0, 0, 1, MODE_EXHAUSTIVE, 10, LOG2_W_MAX, 0);
    item.set_codes("0", "0");
    item = single_bin("rate data E5a K=20", 1, 1, 0, MODE_DATA, 20, LOG2_W_MAX, 0);
    item.set_codes(e5a_data, "0");
    item = single_bin("rate pilot L5 K=20", 2, 2, 0, MODE_PILOT, 20, LOG2_W_MAX, 0);
    item.set_codes(NH10, NH20);
    item = single_bin("rate pilot E5a K=20", 3, 3, 0, MODE_PILOT, 20, LOG2_W_MAX, 0);
    item.set_codes("0", e5a_pilot);
    item = single_bin("rate data L5 K=10", 0, 4, 0, MODE_DATA, 10, LOG2_W_MAX, 0);
    item.set_codes(NH10, "0");
    item = single_bin("rate data E5b K=4", 1, 5, 0, MODE_DATA, 4, LOG2_W_MAX, 0);
    item.set_codes("0010", "0");
    item = dual_bin("rate dual E5a K=10", 2, 6, 0, 10, LOG2_W_MAX, 0);
    item.set_codes(e5a_data, e5a_pilot);
    // only the exhaustive mode is bound to the FFT rate
    foreach (items[i]) begin
      items[i].rate_checked = (items[i].mode == MODE_EXHAUSTIVE);
      items[i].new_job = (items[i].tag.bin == 0);
      set_exponents(items[i], 30, 3);
      items[i].fill_random(14);
    end
  endfunction

  // dual L5 at K = 10 over the largest window, for the phase rate
  function automatic void build_rate_cases();
    comb_bin item;
    int w0 = $urandom_range(0, NP - 1);
    for (int b = 0; b < 3; b++) begin
      item = dual_bin("rate dual L5 K=10", 0, 0, b, 10, LOG2_W_MAX, w0);
      item.set_codes(NH10, NH20);
      item.new_job = (b == 0);
      set_exponents(item, 30 + b, 3);
      item.fill_random(14);
      plant_some(item, 4, 10);
    end
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int planted_plus;
    int counted;
    void'($value$plusargs("stall=%d", stall_percent));
    void'($value$plusargs("gap=%d", gap_percent));
    void'($value$plusargs("rate=%d", rate_run));
    void'($value$plusargs("cases=%s", case_group));
    void'($value$plusargs("reset_item=%d", reset_item));

    sbk_model_init(LOG2_N);
    board = new();
    driver = new(planes, board);
    monitor = new(results, board);
    driver.full_speed = (rate_run != 0);
    if (rate_run == 2) build_mode_rate_cases();
    else if (rate_run != 0) build_rate_cases();
    else if (case_group == "directed") directed_cases(0);
    else if (case_group == "limits") build_mode_cases();
    else if (case_group == "modes") mode_cases();
    else build_cases();
    if (reset_item >= 0 && reset_item + 1 < items.size()) begin
      items[reset_item].reset_at = items[reset_item].window() / 2;
      items[reset_item + 1].new_job = 1'b1;
    end
    foreach (items[i]) items[i].predict();

    kill.valid = 1'b0;
    kill.tag = '0;
    kill.whole_job = 1'b0;
    kill.last_seq = '0;
    rst_n = 1'b0;
    driver.idle();
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    fork
      monitor.run();
    join_none

    // the first write comes in the first cycle after reset
    foreach (items[i]) driver.send_bin(items[i]);
    driver.idle();

    begin
      int waited;
      waited = 0;
      while (board.pending.size() != 0 && waited < WATCHDOG) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat (200) @(posedge clk);

    // summary
    planted_plus = 0;
    foreach (items[i]) planted_plus += items[i].planted_minority_plus;
    if (board.pending.size() != 0) fail($sformatf("%0d bins never finished", board.pending.size()));
    if (rate_run != 2 && case_group != "directed" && case_group != "modes" && (board.planted_checked == 0 || board.planted_combination_checked == 0)) begin
      fail("no planted coherent sum was checked");
    end
    if (rate_run == 0 && case_group != "directed" && case_group != "modes" && planted_plus == 0) fail("no planted window had a +1 minority");
    if (reset_item >= 0 && board.lost == 0) fail("the reset in traffic found no open bin");
    counted = 0;
    foreach (items[i]) counted += items[i].formula_checked;
    if (counted == 0) fail("no bin had its counts checked against the formulas");
    if (board.noise_ends > 0) $display("tb_comb: %0d noise passes ended with a bin end", board.noise_ends);
    if (board.killed_tags.size() > 0) begin
      $display("tb_comb: %0d results of killed bins were dropped by the testbench", board.killed_results);
    end

    if (rate_run != 0) begin
      foreach (items[i]) begin
        int seq;
        real per_phase;
        seq = items[i].seq;
        if (!board.first_result_cycle.exists(seq)) continue;
        per_phase = real'(board.last_result_cycle[seq] - board.first_result_cycle[seq]) /
                    real'(items[i].window() - 1);
        $display("tb_comb: %s, %0d phases, %.2f cycles per phase (target %0d)", items[i].name,
                 items[i].window(), per_phase, RATE_TARGET);
        if (per_phase > RATE_TARGET && items[i].rate_checked) fail($sformatf("%s: %.2f cycles per phase", items[i].name, per_phase));
      end
    end

    $display("tb_comb: N=%0d, %0d bins and noise passes, %0d lost to reset, %0d planted sums (%0d with a unique combination, %0d with a +1 minority)",
             N, board.done_count, board.lost, board.planted_checked, board.planted_combination_checked,
             planted_plus);
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
