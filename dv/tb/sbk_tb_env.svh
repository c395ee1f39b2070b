// =============================================================================
// sbk_tb_env.svh : testbench environment and register-level sequences
// =============================================================================

class sbk_env;
  virtual sbk_tb_sys_if sys;
  sbk_apb_driver        apb;
  sbk_axi_memory        axi;
  sbk_fe_driver         fe;
  sbk_scoreboard        sb;
  sbk_rings             rings;
  bit                   offload;

  sbk_code_set          code_sets[CODE_SETS];
  int                   next_job[CTX];
  int                   record_count[CTX];
  int                   lost_records[CTX];
  bit [39:0]            next_base;
  longint unsigned      record_limit = 64'd20_000_000;

  // Cleared on a gate netlist, which keeps none of the buses between units
  // that the monitors watch. Records are then checked against the model
  // alone and the link state is read from SLOT_STATUS.
  bit                   monitored = 1'b1;

  // front-end sample port to core domain: FIFO write, two synchronizer
  // flops and the empty flag
  localparam int        CROSSING_CYCLES = 4;

  function new(virtual sbk_tb_sys_if sys, virtual sbk_tb_apb_if apb_vif,
               virtual sbk_tb_axi_if axi_vif, virtual sbk_tb_fe_if fe_vif, bit offload);
    this.sys     = sys;
    this.offload = offload;
    apb = new(apb_vif, sys);
    sb  = new();
    if (offload) axi = new(axi_vif, sys);
    else         fe  = new(fe_vif, sys);
    rings = new(sys, apb, axi, offload);
    next_base = 40'h08_0000_0000 + 40'($urandom_range(4095, 0));
  endfunction

  // Records and bursts taken from the ports alone
  function void unmonitor();
    monitored = 1'b0;
    if (offload) axi.match_requests = 1'b0;
  endfunction

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  task automatic start();
    bit [31:0] value;

    apb.idle_pins();
    if (offload) axi.idle_pins();
    else         fe.idle_pins();
    sys.core_rst_n = 1'b0;
    sys.fe_rst_n   = 1'b0;
    if (offload) axi.run();
    else         fe.run();

    // both resets longer than their minimum of 8 cycles
    repeat (24) @(posedge sys.core_clk);
    if (!offload) begin
      repeat (10) @(posedge sys.fe_clk);
      sys.fe_rst_n <= 1'b1;
    end
    @(posedge sys.core_clk);
    sys.core_rst_n <= 1'b1;
    @(posedge sys.core_clk);

    apb.read_ok(REG_ID, value);
    if (value !== ID_VALUE) `SBK_ERROR(("ID reads 0x%08h, expected 0x%08h", value, ID_VALUE));
    apb.read_ok(REG_BUILD, value);
    if (value[7:0] !== 8'(LOG2_N) || value[15:8] !== 8'(LOG2_W_MAX) || value[16] !== offload)
      `SBK_ERROR(("BUILD reads 0x%08h, expected log2 N %0d, log2 W max %0d, build %0d",
                  value, LOG2_N, LOG2_W_MAX, offload));
    software_setup();
  endtask

  // Rings and interrupts as a driver sets them up after every core reset
  task automatic software_setup(int ring_log2 = -1, bit [CTX-1:0] irq_enable = '1);
    rings.setup_all(ring_log2);
    rings.irq_enable = irq_enable;
    apb.write_ok(REG_IRQ_ENABLE, 32'(irq_enable));
  endtask

  // State that a core reset returns to reset values
  function void forget_core_state();
    foreach (code_sets[s]) code_sets[s] = null;
    foreach (next_job[c]) next_job[c] = 0;
    foreach (record_count[c]) record_count[c] = 0;
    foreach (lost_records[c]) lost_records[c] = 0;
    for (int c = 0; c < CTX; c++) sb.pending[c].delete();
    sbk_hub::records.delete();
    sbk_hub::results.delete();
    sbk_hub::bin_events.delete();
    sbk_hub::slots.delete();
    sbk_hub::plane_headers.delete();
    rings.forget();
    if (offload) axi.flush();
  endfunction

  // Core reset alone, leaving the last edge at reset release
  // An APB read of ID is held in its access phase through the reset and must
  // not complete. It is dropped one cycle before the release, as the
  // master's own reset would, so the first cycle after it is free.
  task automatic core_reset(int cycles);
    bit probe;
    @(posedge sys.core_clk);
    sys.core_rst_n <= 1'b0;
    probe = !apb.busy;
    if (probe) begin
      apb.busy = 1'b1;
      apb.vif.psel    <= 1'b1;
      apb.vif.penable <= 1'b0;
      apb.vif.pwrite  <= 1'b0;
      apb.vif.paddr   <= REG_ID;
    end
    for (int n = 1; n <= cycles; n++) begin
      @(posedge sys.core_clk);
      if (probe) begin
        if (n >= 2 && apb.vif.pready !== 1'b0)
          `SBK_ERROR(("PREADY is %b in cycle %0d of a core reset with an access pending", apb.vif.pready, n));
        apb.vif.psel    <= (n < cycles - 1);
        apb.vif.penable <= (n < cycles - 1);
      end
    end
    forget_core_state();
    sys.core_rst_n <= 1'b1;
    if (probe) apb.busy = 1'b0;
  endtask

  task automatic fe_reset(int cycles);
    @(posedge sys.fe_clk);
    sys.fe_rst_n <= 1'b0;
    repeat (cycles) @(posedge sys.fe_clk);
    sys.fe_rst_n <= 1'b1;
  endtask

  task automatic wait_linked(int limit);
    longint unsigned begin_cycle;
    bit [31:0]       value;
    begin_cycle = sbk_hub::core_cycle;
    forever begin
      if (monitored) begin
        if (sbk_hub::linked) return;
        @(posedge sys.core_clk);
      end else begin
        apb.read_ok(REG_SLOT_STATUS, value);
        if (value[9]) return;
      end
      if (sbk_hub::core_cycle - begin_cycle > limit)
        $fatal(1, "front end not linked after %0d core cycles", limit);
    end
  endtask

  // ===========================================================================
  // Code sets
  // ===========================================================================

  task automatic load_code_set(int set, sbk_code_set code, bit expect_refusal = 1'b0);
    bit error;
    bit refused;
    refused = 1'b0;
    apb.write_ok(REG_CODE_SEL, 32'(set));
    for (int w = 0; w < CODE_SET_WORDS; w++) begin
      apb.write(REG_CODE_DATA, code.word(w), error);
      refused |= error;
      if (error && !expect_refusal)
        `SBK_ERROR(("CODE_DATA word %0d of set %0d refused with PSLVERR", w, set));
    end
    if (expect_refusal && !refused)
      `SBK_ERROR(("CODE_DATA writes to set %0d named by a queued job were not refused", set));
    if (!expect_refusal) code_sets[set] = code;
  endtask

  // ===========================================================================
  // Capture, receiver build
  // ===========================================================================

  // Starts a capture and returns the front-end count at the write
  task automatic capture_write(int ctx, bit [1:0] slots, bit expect_refusal, bit no_idle,
                               output longint unsigned count_at_write);
    bit [31:0] unused;
    bit        error;
    bit [31:0] command;
    command        = '0;
    command[1:0]   = slots;
    command[5:4]   = 2'(ctx);
    apb.transfer(1'b1, REG_CAPTURE, command, unused, error, no_idle);

    // A sample taken at the port a few core cycles before the setup phase is
    // still crossing into the core domain, so it arrives after the write.
    count_at_write = fe.count_by(apb.setup_cycle - CROSSING_CYCLES);
    if (error != expect_refusal)
      `SBK_ERROR(("CAPTURE of slots %b for ctx %0d: PSLVERR %0d, expected %0d",
                  slots, ctx, error, expect_refusal));
  endtask

  task automatic release_slots(int ctx, bit [1:0] slots, bit expect_refusal);
    bit        error;
    bit [31:0] command;
    command      = '0;
    command[1:0] = slots;
    command[5:4] = 2'(ctx);
    command[8]   = 1'b1;
    apb.write(REG_CAPTURE, command, error);
    if (error != expect_refusal)
      `SBK_ERROR(("release of slots %b by ctx %0d: PSLVERR %0d, expected %0d",
                  slots, ctx, error, expect_refusal));
  endtask

  task automatic slot_state(int slot, output int state, output int owner);
    bit [31:0] value;
    apb.read_ok(REG_SLOT_STATUS, value);
    state = int'(value[4 * slot +: 2]);
    owner = int'(value[4 * slot + 2 +: 2]);
  endtask

  task automatic wait_slot_state(int slot, int state, longint unsigned limit);
    int              now_state;
    int              owner;
    longint unsigned begin_cycle;
    begin_cycle = sbk_hub::core_cycle;
    forever begin
      slot_state(slot, now_state, owner);
      if (now_state == state) break;
      if (sbk_hub::core_cycle - begin_cycle > limit)
        $fatal(1, "slot %0d stayed in state %0d, expected %0d", slot, now_state, state);
      repeat (2000) @(posedge sys.core_clk);
    end
  endtask

  // Capture into one slot, wait until valid and check the first sample
  task automatic capture_slot(int ctx, int slot, bit no_idle, output longint unsigned first);
    longint unsigned count_at_write;
    bit [31:0]       value;
    int              state;
    int              owner;

    capture_write(ctx, 2'(1 << slot), 1'b0, no_idle, count_at_write);
    wait_slot_state(slot, SLOT_VALID, 64'd4 * SLOT_SAMPLES * 32);
    slot_state(slot, state, owner);
    if (owner != ctx) `SBK_ERROR(("slot %0d owned by ctx %0d, expected %0d", slot, owner, ctx));
    apb.read_ok(slot == 0 ? REG_SLOT0_FIRST : REG_SLOT1_FIRST, value);
    first = value;
    if (first < count_at_write)
      `SBK_ERROR(("slot %0d starts at front-end count %0d, before the capture write at count %0d",
                  slot, first, count_at_write));
    if (first > count_at_write + 16)
      `SBK_ERROR(("slot %0d starts at front-end count %0d, more than 16 samples after the write at %0d",
                  slot, first, count_at_write));
    $display("[%0t] slot %0d captured for ctx %0d from front-end count %0d (write at %0d)",
             $time, slot, ctx, first, count_at_write);
  endtask

  // ===========================================================================
  // Jobs
  // ===========================================================================

  function sbk_job new_job(string name, int ctx, sbk_job_cfg cfg);
    sbk_job job;
    job      = new();
    job.name = name;
    job.ctx  = ctx;
    job.cfg  = cfg;
    foreach (code_sets[s]) job.sets[s] = code_sets[s];
    return job;
  endfunction

  // Offload snapshot generated from the signal, placed at a fresh address
  function void offload_snapshot(sbk_job job, sbk_signal signal, int extra);
    int length;
    length         = job.cfg.snapshot_needed() + extra;
    job.cfg.length = 20'(length);
    job.cfg.base   = next_base;
    job.snapshot   = new[length];
    foreach (job.snapshot[i]) job.snapshot[i] = signal.sample(i);
    axi.load(next_base, job.snapshot);
    next_base += 40'h10_0000 + 40'($urandom_range(4095, 0));
  endfunction

  // Receiver snapshot from the slot contents
  function void slot_snapshot(sbk_job job, longint unsigned first, int samples, output longint signal_base);
    if (!fe.snapshot(first, samples, job.snapshot, signal_base))
      $fatal(1, "front-end history lacks counts %0d to %0d", first, first + samples - 1);
  endfunction

  // Phase of the first code period in block 0 of a bin
  function void truth_of(sbk_job job, sbk_signal signal, longint signal_base, int bin,
                         output real phase, output longint tier);
    real    rate;
    real    origin;
    real    boundary;
    longint period;
    rate     = real'(job.cfg.rate_word(bin)) / RATE_ONE;
    origin   = real'(signal_base) + real'(job.cfg.start);
    boundary = signal.next_boundary(origin, period);
    phase    = (boundary - origin) / rate;
    tier     = period + signal.secondary_offset;
  endfunction

  function void set_truth(sbk_job job, sbk_signal signal, longint signal_base, int bin);
    real    phase;
    longint tier;
    truth_of(job, signal, signal_base, bin, phase, tier);
    job.truth.valid = 1'b1;
    job.truth.bin   = bin;
    if (sb.script_prefix != "") job.truth.source = signal.describe(signal_base);
    job.truth.phase = int'(phase) % NP;
    expected_combination(job, signal, tier);
  endfunction

  // Recovery is then required of the model on the job's signal without
  // noise, and the engine's record of the noisy snapshot is only reported.
  // The generator draws no random number for a noise-free sample, so the
  // test's random stream is unchanged.
  function void noise_free_truth(sbk_job job, sbk_signal signal, longint signal_base);
    bit noise_on;
    noise_on = signal.noise_on;
    signal.noise_on = 1'b0;
    job.clean_snapshot = new[job.snapshot.size()];
    foreach (job.clean_snapshot[i]) job.clean_snapshot[i] = signal.sample(signal_base + i);
    signal.noise_on = noise_on;
    job.truth.noise_free = 1'b1;
  endfunction

  // Lowest hypothesis index equivalent to the signal, that is with the same
  // chips over the K blocks up to one overall sign. Equivalent hypotheses tie
  // on every sample and the tie keeps the lowest index. Sign pairs are taken
  // in the order of the combiner's hypothesis index.
  function void expected_combination(sbk_job job, sbk_signal signal, longint tier);
    sbk_mode_e mode;
    int        n_data;
    int        n_pilot;
    int        k_blocks;
    int        injected[2 * K_MAX];
    int        candidate[2 * K_MAX];
    int        count;
    bit [1:0]  pair_bits[4];
    int        pair_count;

    mode     = sbk_mode_e'(job.cfg.mode);
    n_data   = signal.data_code.secondary_length();
    n_pilot  = signal.pilot_code.secondary_length();
    k_blocks = int'(job.cfg.k);
    foreach (injected[i]) injected[i] = 0;
    for (int k = 0; k < k_blocks; k++) begin
      injected[k]            = signal.pilot_code.secondary_chip(sbk_signal::modulo(tier + k, n_pilot));
      injected[k_blocks + k] = signal.data_code.secondary_chip(sbk_signal::modulo(tier + k, n_data))
                             * signal.nav_sign(sbk_signal::floor_div(tier + k, n_data));
    end
    count = (mode == MODE_DUAL) ? 2 * k_blocks : k_blocks;

    // bits 17:16 of (+1, +1), (-1, -1), (+1, -1), (-1, +1)
    pair_bits  = '{2'b00, 2'b11, 2'b10, 2'b01};
    pair_count = (mode == MODE_DUAL) ? 4 : 1;
    job.truth.combination = '0;
    job.truth.crossing    = 1'b0;

    for (int q = 0; q < n_pilot; q++) begin
      for (int pair = 0; pair < pair_count; pair++) begin
        bit [31:0] combination;
        bit        crossing;
        crossing = (q % n_data + k_blocks - 1 >= n_data);
        if (pair >= 2 && !crossing) continue;
        combination        = '0;
        combination[15:0]  = 16'(q);
        combination[17:16] = pair_bits[pair];
        void'(sbk_scoreboard::hypothesis_chips(signal.data_code, signal.pilot_code, mode, k_blocks,
                                               combination, candidate));
        if (sbk_scoreboard::distance_up_to_sign(injected, candidate, count) == 0) begin
          job.truth.combination = combination;
          job.truth.crossing    = crossing;
          return;
        end
      end
    end
    $fatal(1, "%s: no hypothesis matches the injected secondary chips", job.name);
  endfunction

  task automatic write_descriptor(int ctx, sbk_job_cfg cfg);
    for (int w = 0; w < DESC_WORDS; w++)
      apb.write_ok(CTX_BASE + CTX_STRIDE * 16'(ctx) + CTX_DESC + 16'(4 * w), cfg.word(w));
  endtask

  // Submits a descriptor and checks the answer against the expected status
  task automatic submit(int ctx, sbk_job_cfg cfg, sbk_submit_e expected, output bit accepted);
    bit [31:0] unused;
    bit [31:0] status;
    bit        error;
    bit [15:0] block;
    block = CTX_BASE + CTX_STRIDE * 16'(ctx);

    write_descriptor(ctx, cfg);
    apb.write(block + CTX_SUBMIT, 32'($urandom), error);
    apb.read_ok(block + CTX_SUBMIT_STAT, status);
    accepted = !error;
    sb.cg_submit.sample(int'(status[3:0]));

    if (error != (expected != SUBMIT_ACCEPTED))
      `SBK_ERROR(("ctx %0d submission: PSLVERR %0d, expected status %s (%s)",
                  ctx, error, expected.name(), cfg.describe()));
    if (status[3:0] !== expected)
      `SBK_ERROR(("ctx %0d SUBMIT_STATUS code %0d, expected %0d %s (%s)",
                  ctx, status[3:0], expected, expected.name(), cfg.describe()));
    if (accepted && status[15:8] !== 8'(next_job[ctx]))
      `SBK_ERROR(("ctx %0d accepted job number %0d, expected %0d", ctx, status[15:8], next_job[ctx]));
    if (!accepted && next_job[ctx] != 0 && status[15:8] !== 8'(next_job[ctx] - 1))
      `SBK_ERROR(("ctx %0d job number changed to %0d on a refusal, expected %0d",
                  ctx, status[15:8], next_job[ctx] - 1));
    if (accepted) next_job[ctx]++;
  endtask

  task automatic submit_job(sbk_job job);
    bit accepted;
    job.number       = next_job[job.ctx];
    job.submit_cycle = sbk_hub::core_cycle;
    submit(job.ctx, job.cfg, SUBMIT_ACCEPTED, accepted);
    if (accepted) sb.expect_job(job);
    $display("[%0t] %s: ctx %0d job %0d submitted (%s)", $time, job.name, job.ctx, job.number,
             job.cfg.describe());
  endtask

  // ===========================================================================
  // Records
  // ===========================================================================

  // Next record from the rings, compared with the model. The copy carried on
  // record_bus is a cross-check only.
  task automatic wait_record(output sbk_job job);
    bit [31:0]       words[RECORD_WORDS];
    int              ctx;
    longint unsigned cycle;

    rings.wait_any(record_limit, ctx);
    if (ctx < 0)
      $fatal(1, "%s: no record within %0d core cycles, %0d jobs outstanding",
             sb.test_name, record_limit, sb.outstanding());
    rings.take(ctx, words);
    cycle = sbk_hub::core_cycle;
    void'(sb.check_words(ctx, words, cycle, job));
    if (monitored) cross_check_bus(ctx, words);
    if (job == null) return;
    record_count[job.ctx]++;
    check_record_count(job.ctx);
    sb.drop_results(job);
  endtask

  task automatic wait_records(int count);
    sbk_job job;
    repeat (count) wait_record(job);
  endtask

  function void cross_check_bus(int ctx, bit [31:0] words[RECORD_WORDS]);
    bit [31:0] bus[RECORD_WORDS];
    foreach (sbk_hub::records[i]) begin
      if (sbk_hub::records[i].ctx != 2'(ctx)) continue;
      sbk_scoreboard::record_words(sbk_hub::records[i], bus);
      sbk_hub::records.delete(i);
      for (int w = 0; w < RECORD_WORDS; w++)
        if (bus[w] !== words[w]) begin
          `SBK_ERROR(("%s: ctx %0d ring entry word %0d is 0x%08h, record_bus carried 0x%08h",
                      sb.test_name, ctx, w, words[w], bus[w]));
          break;
        end
      return;
    end
    `SBK_ERROR(("%s: ctx %0d ring entry with no record on record_bus", sb.test_name, ctx));
  endfunction

  // Record left on record_bus by a job whose ring write failed
  function bit drop_bus_record(int ctx);
    foreach (sbk_hub::records[i])
      if (sbk_hub::records[i].ctx == 2'(ctx)) begin
        sbk_hub::records.delete(i);
        return 1'b1;
      end
    return 1'b0;
  endfunction

  // RECORD_COUNT of a context once its ring is read to the head
  task automatic check_record_count(int ctx);
    bit [31:0] value;
    bit [15:0] now_head;
    if (rings.head[ctx] != rings.tail[ctx]) return;
    apb.read_ok(CTX_BASE + CTX_STRIDE * 16'(ctx) + CTX_RECORD_COUNT, value);
    rings.read_head(ctx, now_head);
    // failed ring writes count as well
    if (now_head == rings.head[ctx] && value !== 32'(record_count[ctx] + lost_records[ctx]))
      `SBK_ERROR(("ctx %0d RECORD_COUNT %0d, expected %0d", ctx, value, record_count[ctx] + lost_records[ctx]));
  endtask

  // Queue occupancy of a context
  task automatic queue_entries(int ctx, output int entries);
    bit [31:0] value;
    apb.read_ok(CTX_BASE + CTX_STRIDE * 16'(ctx) + CTX_QUEUE, value);
    entries = int'(value[2:0]);
  endtask
endclass
