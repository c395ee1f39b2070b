// =============================================================================
// sbk_tb_signal.svh : code sets and tiered L5 / E5a signal source
// =============================================================================

// =============================================================================
// Code set, primary and secondary chips with bit 1 standing for -1
// =============================================================================

class sbk_code_set;
  bit primary[];
  bit secondary[];
  int length_field;

  function new();
    primary   = new[PRIMARY_CHIPS];
    secondary = new[1];
  endfunction

  function void random_primary();
    foreach (primary[i]) primary[i] = 1'($urandom_range(1, 0));
  endfunction

  // Chips given as text, '1' for -1, as the secondary code tables print them
  function void secondary_from_text(string chips);
    secondary = new[chips.len()];
    foreach (secondary[i]) secondary[i] = (chips[i] == "1");
    length_field = chips.len();
  endfunction

  function void random_secondary(int length);
    secondary = new[length];
    foreach (secondary[i]) secondary[i] = 1'($urandom_range(1, 0));
    length_field = length;
  endfunction

  function int primary_chip(int index);
    return primary[index] ? -1 : 1;
  endfunction

  function int secondary_chip(int index);
    return secondary[index] ? -1 : 1;
  endfunction

  function int secondary_length();
    return secondary.size();
  endfunction

  // CODE_DATA layout: 320 primary words, 4 secondary words, the length
  function bit [31:0] word(int index);
    bit [31:0] value;
    value = '0;
    if (index < 320) begin
      for (int b = 0; b < 32; b++)
        if (32 * index + b < PRIMARY_CHIPS) value[b] = primary[32 * index + b];
    end else if (index < 324) begin
      for (int b = 0; b < 32; b++)
        if (32 * (index - 320) + b < secondary.size()) value[b] = secondary[32 * (index - 320) + b];
    end else if (index == 324) begin
      value[6:0] = 7'(length_field);
    end
    return value;
  endfunction
endclass

// =============================================================================
// Tiered signal: data on I, pilot on Q, navigation bits on the data channel
// =============================================================================

class sbk_signal;
  sbk_code_set data_code;
  sbk_code_set pilot_code;
  bit          data_on     = 1'b1;
  bit          pilot_on    = 1'b1;

  // timeline in input samples
  real         doppler_hz;
  real         code_doppler;       // chip rate ratio minus one
  real         chip0;              // chip position of sample 0
  int          secondary_offset;   // secondary period index of period 0
  real         carrier_phase0;     // cycles

  // levels in units of the sample value 2c - 15
  real         amplitude;
  real         noise_sigma = 6.0;
  bit          noise_on    = 1'b1;

  // continuous-wave interferer
  real         cw_amplitude = 0.0;
  real         cw_hz        = 0.0;

  bit          nav[];

  function new(sbk_code_set data_code, sbk_code_set pilot_code);
    this.data_code  = data_code;
    this.pilot_code = pilot_code;
    nav = new[4096];
    foreach (nav[i]) nav[i] = 1'($urandom_range(1, 0));
    carrier_phase0   = real'($urandom_range(999, 0)) / 1000.0;
    secondary_offset = 0;
    chip0            = 0.0;
    set_cn0(45.0);
  endfunction

  // C/N0 in dB-Hz against the per-component noise sigma
  function void set_cn0(real cn0_dbhz);
    real sample_rate;
    sample_rate = PERIOD_IN / PERIOD_S;
    amplitude   = noise_sigma * $sqrt(2.0 * (10.0 ** (cn0_dbhz / 10.0)) / sample_rate);
  endfunction

  function real chip_rate();
    return PRIMARY_CHIPS / PERIOD_IN * (1.0 + code_doppler);
  endfunction

  function real chip_position(real index);
    return chip0 + index * chip_rate();
  endfunction

  function int nav_sign(int symbol);
    return nav[((symbol % 4096) + 4096) % 4096] ? -1 : 1;
  endfunction

  function void force_nav(int symbol, int sign);
    nav[((symbol % 4096) + 4096) % 4096] = (sign < 0);
  endfunction

  static function int modulo(longint value, int divisor);
    return int'(((value % divisor) + divisor) % divisor);
  endfunction

  static function int floor_div(longint value, int divisor);
    return int'((value - modulo(value, divisor)) / divisor);
  endfunction

  function real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function int quantize(real value);
    int code;
    code = int'($floor((value + 15.0) / 2.0 + 0.5));
    if (code < 0) code = 0;
    if (code > 15) code = 15;
    return code;
  endfunction

  // Sample byte {cQ, cI} of input index t
  function bit [7:0] sample(longint index);
    real    position;
    longint period;
    int     chip;
    longint tier;
    int     data_value;
    int     pilot_value;
    real    phase;
    real    base_i;
    real    base_q;
    real    value_i;
    real    value_q;
    int     code_i;
    int     code_q;

    position = chip_position(real'(index));
    period   = longint'($floor(position / PRIMARY_CHIPS));
    chip     = int'($floor(position - real'(period) * PRIMARY_CHIPS));
    if (chip >= PRIMARY_CHIPS) chip = PRIMARY_CHIPS - 1;
    if (chip < 0) chip = 0;
    tier = period + secondary_offset;

    data_value  = 0;
    pilot_value = 0;
    if (data_on) begin
      data_value = data_code.primary_chip(chip)
                 * data_code.secondary_chip(modulo(tier, data_code.secondary_length()))
                 * nav_sign(floor_div(tier, data_code.secondary_length()));
    end
    if (pilot_on) begin
      pilot_value = pilot_code.primary_chip(chip)
                  * pilot_code.secondary_chip(modulo(tier, pilot_code.secondary_length()));
    end

    // carrier rotation of (d + j p) / sqrt 2
    phase   = TWO_PI * (carrier_phase0 + doppler_hz * PERIOD_S / PERIOD_IN * real'(index));
    base_i  = amplitude * 0.7071067811865476 * real'(data_value);
    base_q  = amplitude * 0.7071067811865476 * real'(pilot_value);
    value_i = base_i * $cos(phase) - base_q * $sin(phase);
    value_q = base_i * $sin(phase) + base_q * $cos(phase);
    if (cw_amplitude != 0.0) begin
      phase    = TWO_PI * cw_hz * PERIOD_S / PERIOD_IN * real'(index);
      value_i += cw_amplitude * $cos(phase);
      value_q += cw_amplitude * $sin(phase);
    end
    if (noise_on) begin
      value_i += noise_sigma * gauss();
      value_q += noise_sigma * gauss();
    end

    code_i = quantize(value_i);
    code_q = quantize(value_q);
    return {4'(code_q), 4'(code_i)};
  endfunction

  // Tune the signal to the carrier and rate words of one bin exactly
  function void match_bin(bit [31:0] carrier_word, bit [31:0] rate_word);
    real rate;
    real cycles;
    rate         = real'(rate_word) / RATE_ONE;
    cycles       = real'($signed(carrier_word)) / 4294967296.0;
    doppler_hz   = cycles / rate * PERIOD_IN / PERIOD_S;
    code_doppler = RATE_NOMINAL / rate - 1.0;
  endfunction

  // Place a code-period boundary at input index 'boundary', which is the
  // start of secondary period 'tier'
  function void place_boundary(real boundary, int tier);
    chip0            = -boundary * chip_rate();
    secondary_offset = tier;
  endfunction

  // Noise-free parameters and chips as comment lines of a model script
  function string describe(longint signal_base);
    string text;
    text = $sformatf({"# signal base %0d doppler %.17e code_doppler %.17e chip0 %.17e tier %0d ",
                      "carrier_phase %.17e amplitude %.17e sigma %.17e data %0d pilot %0d ",
                      "cw_amplitude %.17e cw_hz %.17e\n# nav "},
                     signal_base, doppler_hz, code_doppler, chip0, secondary_offset, carrier_phase0,
                     amplitude, noise_sigma, data_on, pilot_on, cw_amplitude, cw_hz);
    foreach (nav[i]) text = {text, nav[i] ? "1" : "0"};
    text = {text, "\n# data_code"};
    for (int w = 0; w < CODE_SET_WORDS; w++) text = {text, $sformatf(" %08h", data_code.word(w))};
    text = {text, "\n# pilot_code"};
    for (int w = 0; w < CODE_SET_WORDS; w++) text = {text, $sformatf(" %08h", pilot_code.word(w))};
    return text;
  endfunction

  // Input index of the first period boundary at or after 'index'
  function real next_boundary(real index, output longint period);
    real position;
    position = chip_position(index);
    period   = longint'($ceil(position / PRIMARY_CHIPS - 1.0e-9));
    return (real'(period) * PRIMARY_CHIPS - chip0) / chip_rate();
  endfunction
endclass

// =============================================================================
// Expected detection from the signal truth
// =============================================================================

class sbk_truth;
  bit        valid;
  bit        noise_free;
  string     source;
  int        bin;
  int        phase;
  bit [31:0] combination;
  bit        crossing;
  int        tolerance;
endclass
