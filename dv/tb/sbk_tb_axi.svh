// =============================================================================
// sbk_tb_axi.svh : AXI4 read slave memory with latency and errors
// =============================================================================

class sbk_axi_burst;
  bit [39:0]       address;
  sbk_tag_t        tag;
  bit              error;
  int              error_beat;
  bit              error_checked;
  bit              held;
  longint unsigned requested;
  longint unsigned due_cycle;
endclass

class sbk_axi_write;
  bit [39:0]       address;
  bit              error;
  longint unsigned cycle;
  longint unsigned due_cycle;
endclass

class sbk_axi_request;
  sbk_tag_t        tag;
  bit [39:0]       lines[$];
  bit              started;
  longint unsigned cycle;
endclass

class sbk_axi_memory;
  virtual sbk_tb_axi_if vif;
  virtual sbk_tb_sys_if sys;

  bit [7:0]        memory[bit [39:0]];
  int              max_latency     = 600;
  int              min_latency     = 1;
  int              arready_percent = 70;
  int              rgap_percent    = 10;
  int              max_outstanding;
  longint unsigned bursts;

  // snapshot requests whose bursts are still expected, in issue order
  sbk_axi_request  open_requests[$];
  bit              match_requests = 1'b1;

  // error injection on the first burst of a chosen bin, at a fixed beat
  // when error_beat is not negative
  bit              inject_armed;
  sbk_tag_t        inject_tag;
  bit              injected;
  bit              rearm_killed;
  bit              rearmed;
  int              error_beat = -1;

  // read data of an address range held back after a number of its bursts
  bit              hold_armed;
  bit [39:0]       hold_low;
  bit [39:0]       hold_high;
  int              hold_after;
  int              held_bursts;

  sbk_axi_burst    pending[$];

  // ring writes
  int              awready_percent   = 60;
  int              wready_percent    = 70;
  int              min_write_latency = 1;
  int              max_write_latency = 200;
  int              bvalid_percent    = 70;
  sbk_axi_write    aw_queue[$];
  bit [127:0]      w_beats[$];
  bit [127:0]      w_bursts[$][$];
  sbk_axi_write    responses[$];
  sbk_axi_write    write_log[$];
  bit              write_error_armed;
  bit [39:0]       write_error_low;
  bit [39:0]       write_error_high;
  bit              write_error_injected;

  function new(virtual sbk_tb_axi_if vif, virtual sbk_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void idle_pins();
    vif.arready = 1'b0;
    vif.rvalid  = 1'b0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bid     = '0;
    vif.bresp   = '0;
  endfunction

  function void load(bit [39:0] base, bit [7:0] bytes[]);
    foreach (bytes[i]) memory[base + 40'(i)] = bytes[i];
  endfunction

  // Bytes never written read as a hash of their address
  function bit [7:0] peek(bit [39:0] address);
    if (memory.exists(address)) return memory[address];
    return address[7:0] ^ address[15:8] ^ 8'h5A;
  endfunction

  function void arm_error(sbk_tag_t tag);
    inject_armed = 1'b1;
    inject_tag   = tag;
    injected     = 1'b0;
    rearmed      = 1'b0;
  endfunction

  // Bursts at or above 'low' and below 'high' return their data only after
  // release_hold, except the first 'after' of them
  function void hold_range(bit [39:0] low, bit [39:0] high, int after);
    hold_armed  = 1'b1;
    hold_low    = low;
    hold_high   = high;
    hold_after  = after;
    held_bursts = 0;
  endfunction

  // Held bursts become due at once and later bursts are not held
  function void release_hold();
    hold_armed = 1'b0;
    foreach (pending[i])
      if (pending[i].held) begin
        pending[i].held      = 1'b0;
        pending[i].due_cycle = sbk_hub::core_cycle;
      end
  endfunction

  // Bursts already issued still return after a core reset, which the engine
  // must drain, so only the request bookkeeping is dropped
  function void flush();
    open_requests.delete();
    sbk_hub::requests.delete();
    sbk_hub::request_cycles.delete();
    sbk_hub::kills.delete();
  endfunction

  // Request that the burst at 'address' belongs to. Requests passed over must
  // have been killed, because the ingest drops killed work it has not issued.
  function bit match_request(bit [39:0] address, output sbk_tag_t tag, output bit first,
                             output longint unsigned requested);
    sbk_read_req_t  request;
    sbk_axi_request entry;
    bit [39:0]      low;
    bit [39:0]      high;
    int             found;

    while (sbk_hub::requests.size() != 0) begin
      request = sbk_hub::requests.pop_front();
      entry   = new();
      entry.tag   = request.tag;
      entry.cycle = sbk_hub::request_cycles.pop_front();
      low  = request.base + 40'(request.first);
      high = low + 40'(request.count) - 40'd1;
      for (bit [39:0] line = {low[39:8], 8'h00}; line <= {high[39:8], 8'h00}; line += 40'd256)
        entry.lines.push_back(line);
      open_requests.push_back(entry);
    end

    found = -1;
    foreach (open_requests[i]) begin
      if (found < 0 && open_requests[i].lines.size() != 0 && open_requests[i].lines[0] == address) found = i;
    end
    if (found < 0) return 1'b0;

    for (int i = 0; i < found; i++) begin
      if (!sbk_hub::killed(open_requests[0].tag))
        `SBK_ERROR(("AXI burst at 0x%010h skips %0d bursts of ctx %0d job %0d bin %0d, which was not killed",
                    address, open_requests[0].lines.size(), open_requests[0].tag.ctx,
                    open_requests[0].tag.job, open_requests[0].tag.bin));
      void'(open_requests.pop_front());
    end

    entry = open_requests[0];
    tag       = entry.tag;
    first     = !entry.started;
    requested = entry.cycle;
    entry.started = 1'b1;
    void'(entry.lines.pop_front());
    if (entry.lines.size() == 0) void'(open_requests.pop_front());
    return 1'b1;
  endfunction

  task automatic run();
    fork
      address_channel();
      data_channel();
      write_channels();
    join_none
  endtask

  // ===========================================================================
  // Read address channel
  // ===========================================================================

  task automatic address_channel();
    sbk_axi_burst    burst;
    sbk_tag_t        tag;
    bit              first;
    longint unsigned requested;
    forever begin
      @(posedge vif.clk);
      if (sys.core_rst_n !== 1'b1) begin
        flush();
        vif.arready <= 1'b0;
        continue;
      end

      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        if (vif.arid !== 4'd0)    `SBK_ERROR(("AXI ARID %0d, expected 0", vif.arid));
        if (vif.arlen !== 8'd15)  `SBK_ERROR(("AXI ARLEN %0d, expected 15", vif.arlen));
        if (vif.arsize !== 3'd4)  `SBK_ERROR(("AXI ARSIZE %0d, expected 4", vif.arsize));
        if (vif.arburst !== 2'd1) `SBK_ERROR(("AXI ARBURST %0d, expected INCR", vif.arburst));
        if (vif.araddr[7:0] !== 8'h00)
          `SBK_ERROR(("AXI burst at 0x%010h is not 256-byte aligned", vif.araddr));
        if (vif.araddr[11:0] > 12'hF00)
          `SBK_ERROR(("AXI burst at 0x%010h crosses a 4 KB boundary", vif.araddr));

        burst = new();
        burst.address   = vif.araddr;
        burst.due_cycle = sbk_hub::core_cycle + longint'($urandom_range(max_latency, min_latency));

        if (!match_requests) begin
          burst.tag = '0;
        end else if (!match_request(vif.araddr, tag, first, requested)) begin
          `SBK_ERROR(("AXI burst at 0x%010h matches no open snapshot request", vif.araddr));
        end else begin
          burst.tag       = tag;
          burst.requested = requested;
          if (inject_armed && !injected && (first || rearmed) && tag.noise == inject_tag.noise
              && tag.ctx == inject_tag.ctx && tag.job == inject_tag.job && tag.bin == inject_tag.bin) begin
            burst.error      = 1'b1;
            burst.error_beat = $urandom_range(15, 0);
            if (error_beat >= 0) burst.error_beat = error_beat;
            injected         = 1'b1;
            $display("[%0t] AXI error injected at 0x%010h beat %0d for ctx %0d job %0d bin %0d",
                     $time, vif.araddr, burst.error_beat, tag.ctx, tag.job, tag.bin);
          end
        end

        if (hold_armed && vif.araddr >= hold_low && vif.araddr < hold_high) begin
          burst.held = (held_bursts >= hold_after);
          held_bursts++;
        end

        pending.push_back(burst);
        bursts++;
        if (pending.size() > 16) `SBK_ERROR(("AXI %0d bursts outstanding, at most 16", pending.size()));
        if (pending.size() > max_outstanding) max_outstanding = pending.size();
      end

      vif.arready <= ($urandom_range(99, 0) < arready_percent);
    end
  endtask

  // ===========================================================================
  // Read data channel, in order
  // ===========================================================================

  task automatic data_channel();
    sbk_axi_burst    burst;
    int              beat;
    int              settle;
    bit [127:0]      data;
    longint unsigned taken;
    forever begin
      @(posedge vif.clk);

      // beats are offered from the first cycle seen out of reset, and RREADY
      // may take one cycle more to rise
      if (sys.core_rst_n !== 1'b1) settle = 0;
      else if (settle < 2) settle++;

      // beat accepted at this edge, or held
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        beat++;
        if (beat == 16) begin
          void'(pending.pop_front());
          beat = 0;
        end
      end else if (vif.rvalid === 1'b1 && sys.core_rst_n === 1'b1) begin
        if (settle >= 2) `SBK_ERROR(("AXI RREADY low with a beat pending"));
        continue;
      end

      if (settle < 1) begin
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
        continue;
      end

      if (pending.size() != 0 && !pending[0].held && pending[0].due_cycle <= sbk_hub::core_cycle
          && $urandom_range(99, 0) >= rgap_percent) begin
        burst = pending[0];
        for (int b = 0; b < 16; b++) data[8 * b +: 8] = peek(burst.address + 40'(16 * beat + b));
        vif.rvalid <= 1'b1;
        vif.rid    <= 4'd0;
        vif.rdata  <= data;
        vif.rresp  <= (burst.error && beat == burst.error_beat) ? 2'b10 : 2'b00;
        vif.rlast  <= (beat == 15);

        // An error on work killed since its slot was taken is ignored and the
        // bin is read again when it runs, so the error is armed for that read.
        // A preempted bin can still be read after its kill.
        if (burst.error && beat == burst.error_beat && !burst.error_checked) begin
          burst.error_checked = 1'b1;
          taken = sbk_hub::slot_taken(burst.tag, burst.requested);
          if (rearm_killed && sbk_hub::killed_within(burst.tag, taken, sbk_hub::core_cycle)) begin
            injected = 1'b0;
            rearmed  = 1'b1;
            $display("[%0t] AXI error at 0x%010h falls on killed work of ctx %0d job %0d bin %0d, armed again",
                     $time, burst.address, burst.tag.ctx, burst.tag.job, burst.tag.bin);
          end
        end
      end else begin
        vif.rvalid <= 1'b0;
        vif.rlast  <= 1'b0;
        vif.rdata  <= {4{32'($urandom)}};
      end
    end
  endtask

  // ===========================================================================
  // Write channels for the result rings
  // ===========================================================================

  function void arm_write_error(bit [39:0] low, bit [39:0] high);
    write_error_armed    = 1'b1;
    write_error_low      = low;
    write_error_high     = high;
    write_error_injected = 1'b0;
  endfunction

  function bit [31:0] peek_word(bit [39:0] address);
    bit [31:0] value;
    for (int b = 0; b < 4; b++) value[8 * b +: 8] = peek(address + 40'(b));
    return value;
  endfunction

  // An address and its data burst are paired in order, then answered
  function void pair_writes();
    sbk_axi_write write;
    bit [127:0]   beats[$];
    while (aw_queue.size() != 0 && w_bursts.size() != 0) begin
      write = aw_queue.pop_front();
      beats = w_bursts.pop_front();
      write.due_cycle = sbk_hub::core_cycle + longint'($urandom_range(max_write_latency, min_write_latency));
      if (write_error_armed && !write_error_injected
          && write.address >= write_error_low && write.address <= write_error_high) begin
        write.error          = 1'b1;
        write_error_injected = 1'b1;
        $display("[%0t] AXI write error injected at 0x%010h", $time, write.address);
      end
      if (!write.error)
        foreach (beats[beat])
          for (int b = 0; b < 16; b++) memory[write.address + 40'(16 * beat + b)] = beats[beat][8 * b +: 8];
      write_log.push_back(write);
      responses.push_back(write);
    end
  endfunction

  task automatic write_channels();
    sbk_axi_write write;
    forever begin
      @(posedge vif.clk);
      if (sys.core_rst_n !== 1'b1) begin
        aw_queue.delete();
        w_bursts.delete();
        w_beats.delete();
        responses.delete();
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        vif.bvalid  <= 1'b0;
        continue;
      end

      // write address
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        if (vif.awid !== 4'd0)    `SBK_ERROR(("AXI AWID %0d, expected 0", vif.awid));
        if (vif.awlen !== 8'd7)   `SBK_ERROR(("AXI AWLEN %0d, expected 7", vif.awlen));
        if (vif.awsize !== 3'd4)  `SBK_ERROR(("AXI AWSIZE %0d, expected 4", vif.awsize));
        if (vif.awburst !== 2'd1) `SBK_ERROR(("AXI AWBURST %0d, expected INCR", vif.awburst));
        if (vif.awaddr[6:0] !== 7'h00)
          `SBK_ERROR(("AXI write at 0x%010h is not 128-byte aligned", vif.awaddr));
        write = new();
        write.address = vif.awaddr;
        write.cycle   = sbk_hub::core_cycle;
        aw_queue.push_back(write);
      end

      // write data
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (vif.wstrb !== 16'hFFFF) `SBK_ERROR(("AXI WSTRB 0x%04h on a ring write, expected every byte", vif.wstrb));
        w_beats.push_back(vif.wdata);
        if (vif.wlast === 1'b1) begin
          if (w_beats.size() != 8) `SBK_ERROR(("AXI write burst of %0d beats, expected 8", w_beats.size()));
          w_bursts.push_back(w_beats);
          w_beats.delete();
        end else if (w_beats.size() >= 8) begin
          `SBK_ERROR(("AXI write burst without WLAST on beat 8"));
        end
      end

      // write response taken
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) void'(responses.pop_front());
      pair_writes();

      vif.awready <= ($urandom_range(99, 0) < awready_percent);
      vif.wready  <= ($urandom_range(99, 0) < wready_percent);
      if (vif.bvalid === 1'b1 && vif.bready !== 1'b1) begin
        vif.bvalid <= 1'b1;
      end else if (responses.size() != 0 && responses[0].due_cycle <= sbk_hub::core_cycle
                   && $urandom_range(99, 0) < bvalid_percent) begin
        vif.bvalid <= 1'b1;
        vif.bid    <= 4'd0;
        vif.bresp  <= responses[0].error ? 2'b10 : 2'b00;
      end else begin
        vif.bvalid <= 1'b0;
        vif.bresp  <= 2'($urandom);
      end
    end
  endtask
endclass
