// =============================================================================
// sbk_tb_job.svh : job configuration, descriptor words and expectations
// =============================================================================

// =============================================================================
// Job configuration
// =============================================================================

class sbk_job_cfg;
  rand bit [2:0]  mode;
  rand bit        channel;
  rand bit [4:0]  k;
  rand bit [3:0]  log2_w;
  rand bit [13:0] w0;
  rand bit [7:0]  bin_count;
  rand bit [19:0] start;
  rand bit [15:0] threshold;
  rand bit [31:0] reserved_word;

  bit [4:0]       blocks;         // full code space
  bit             both;           // full code space, both channels

  bit [3:0]       data_set;
  bit [3:0]       pilot_set;
  bit [3:0]       noise_set;
  bit [1:0]       source;
  bit [31:0]      f0;
  bit [31:0]      df;
  bit [31:0]      r0;
  bit [31:0]      dr;
  bit [19:0]      length;
  bit [39:0]      base;

  constraint c_legal {
    mode inside {3'd0, 3'd1};
    channel == 1'b0;
    k inside {[1:10]};
    log2_w inside {[LOG2_W_MIN:LOG2_W_MAX]};
    w0 < NP;
    bin_count inside {[1:4]};
    start inside {[1:16]};
    threshold inside {[16'h0100:16'h0800]};
  }

  function new();
    data_set  = 0;
    pilot_set = 1;
    noise_set = 2;
    source    = SOURCE_SLOT0;
    base      = '0;
    length    = '0;
    blocks    = '0;
    both      = 1'b0;
  endfunction

  function sbk_job_cfg copy();
    sbk_job_cfg other;
    other = new();
    other.mode          = mode;
    other.channel       = channel;
    other.k             = k;
    other.log2_w        = log2_w;
    other.w0            = w0;
    other.bin_count     = bin_count;
    other.blocks        = blocks;
    other.both          = both;
    other.start         = start;
    other.threshold     = threshold;
    other.reserved_word = reserved_word;
    other.data_set      = data_set;
    other.pilot_set     = pilot_set;
    other.noise_set     = noise_set;
    other.source        = source;
    other.f0            = f0;
    other.df            = df;
    other.r0            = r0;
    other.dr            = dr;
    other.length        = length;
    other.base          = base;
    return other;
  endfunction

  // ===========================================================================
  // Doppler plan
  // ===========================================================================

  static function bit [31:0] rate_for(real doppler_hz);
    return 32'(longint'(RATE_ONE * RATE_NOMINAL / (1.0 + doppler_hz / L5_CARRIER_HZ)));
  endfunction

  static function bit [31:0] carrier_for(real doppler_hz, bit [31:0] rate_word);
    real    cycles;
    longint word;
    cycles = doppler_hz * PERIOD_S / PERIOD_IN * (real'(rate_word) / RATE_ONE);
    word   = longint'(cycles * 4294967296.0);
    return 32'(word);
  endfunction

  // Bins at low_hz + b step_hz, code Doppler carried in the rate words
  function void plan_bins(real low_hz, real step_hz);
    bit [31:0] r1;
    bit [31:0] f1;
    r0 = rate_for(low_hz);
    r1 = rate_for(low_hz + step_hz);
    f0 = carrier_for(low_hz, r0);
    f1 = carrier_for(low_hz + step_hz, r1);
    dr = r1 - r0;
    df = f1 - f0;
  endfunction

  function bit [31:0] carrier_word(int bin);
    return f0 + 32'(bin) * df;
  endfunction

  function bit [31:0] rate_word(int bin);
    return r0 + 32'(bin) * dr;
  endfunction

  function bit [31:0] rate_max();
    bit [31:0] last;
    last = rate_word(bin_count == 0 ? 0 : bin_count - 1);
    return (last > r0) ? last : r0;
  endfunction

  // Blocks of a bin, B in the full-code-space mode
  function int block_count();
    return (mode == MODE_FULL) ? int'(blocks) : int'(k);
  endfunction

  // Smallest snapshot length that passes the submission check
  function int snapshot_needed();
    longint span;
    span = ((longint'(block_count() + 1) * NP - 1) * longint'(rate_max())) >>> 30;
    return int'(start) + int'(span) + 3;
  endfunction

  // ===========================================================================
  // Descriptor words
  // ===========================================================================

  function bit [31:0] word(int index);
    bit [31:0] value;
    value = '0;
    case (index)
      0:  begin
            value[2:0]   = mode;
            value[3]     = channel;
            value[8:4]   = k;
            value[12:9]  = log2_w;
            value[23:16] = bin_count;
            value[28:24] = blocks;
            value[29]    = both;
          end
      1:  begin
            value[3:0]   = data_set;
            value[7:4]   = pilot_set;
            value[11:8]  = noise_set;
            value[13:12] = source;
          end
      2:  value[13:0]  = 14'(w0);
      3:  value          = f0;
      4:  value          = df;
      5:  value          = r0;
      6:  value          = dr;
      7:  value[19:0]  = start;
      8:  value[19:0]  = length;
      9:  value[15:0]  = threshold;
      10: value          = base[31:0];
      11: value[7:0]   = base[39:32];
      default: value     = reserved_word ^ 32'(index);
    endcase
    return value;
  endfunction

  function string describe();
    return $sformatf({"mode %0d ch %0d K %0d B %0d both %0d log2W %0d w0 %0d bins %0d sets %0d/%0d/%0d ",
                      "src %0d start %0d len %0d T 0x%04h f0 0x%08h df 0x%08h r0 0x%08h ",
                      "dr 0x%08h base 0x%010h"},
                     mode, channel, k, blocks, both, log2_w, w0, bin_count, data_set, pilot_set, noise_set, source,
                     start, length, threshold, f0, df, r0, dr, base);
  endfunction
endclass

// =============================================================================
// Accepted job awaiting its record
// =============================================================================

class sbk_job;
  string           name;
  int              ctx;
  int              number;
  sbk_job_cfg      cfg;
  sbk_code_set     sets[CODE_SETS];
  bit [7:0]        snapshot[];
  bit [7:0]        clean_snapshot[];
  bit [31:0]       clean_record[RECORD_WORDS];
  sbk_truth        truth;
  bit              expect_axi_error;
  int              fail_bin;
  bit              expect_retry;
  sbk_status_e     end_status = STATUS_OK;
  bit              abort_or_flush;
  bit              timeout_or_ok;
  longint unsigned submit_cycle;
  longint unsigned record_cycle;
  bit [31:0]       expected[RECORD_WORDS];
  bit [31:0]       got[RECORD_WORDS];
  bit              matched;

  function new();
    truth = new();
  endfunction
endclass
