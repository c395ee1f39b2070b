// =============================================================================
// sbk_tb_fe.svh : front-end sample driver on its own clock
// =============================================================================

class sbk_fe_driver;
  virtual sbk_tb_fe_if  vif;
  virtual sbk_tb_sys_if sys;
  sbk_signal            source;
  int                   gap_percent;

  // samples seen by the engine since the front-end reset ended, by count
  bit [7:0]             history[$];
  longint               history_index[$];
  longint unsigned      history_cycle[$];
  longint               next_index;
  bit [7:0]             next_sample;

  function new(virtual sbk_tb_fe_if vif, virtual sbk_tb_sys_if sys);
    this.vif = vif;
    this.sys = sys;
  endfunction

  function void idle_pins();
    vif.valid = 1'b0;
    vif.i     = '0;
    vif.q     = '0;
  endfunction

  function longint unsigned count();
    return longint'(history.size());
  endfunction

  // Samples taken at the port by the given core cycle
  function longint unsigned count_by(longint unsigned cycle);
    longint unsigned samples;
    samples = history.size();
    while (samples > 0 && history_cycle[samples - 1] > cycle) samples--;
    return samples;
  endfunction

  task automatic run();
    fork
      drive();
    join_none
  endtask

  task automatic drive();
    bit valid;
    forever begin
      @(posedge vif.clk);

      // bookkeeping of what the engine sampled at this edge
      if (sys.fe_rst_n !== 1'b1) begin
        history.delete();
        history_index.delete();
        history_cycle.delete();
      end else if (vif.valid === 1'b1) begin
        history.push_back({vif.q, vif.i});
        history_index.push_back(next_index);
        history_cycle.push_back(sbk_hub::core_cycle);
        next_index++;
      end

      // next sample
      valid = (source != null) && ($urandom_range(99, 0) >= gap_percent);
      if (valid) begin
        next_sample = source.sample(next_index);
        vif.valid <= 1'b1;
        vif.i     <= next_sample[3:0];
        vif.q     <= next_sample[7:4];
      end else begin
        vif.valid <= 1'b0;
        vif.i     <= 4'($urandom);
        vif.q     <= 4'($urandom);
      end
    end
  endtask

  // Snapshot bytes of 'samples' engine counts from 'first'
  function bit snapshot(longint unsigned first, int samples, output bit [7:0] bytes[],
                        output longint signal_index);
    if (first + longint'(samples) > longint'(history.size())) return 1'b0;
    bytes = new[samples];
    foreach (bytes[i]) bytes[i] = history[first + i];
    signal_index = history_index[first];
    if (history_index[first + samples - 1] != signal_index + samples - 1)
      `SBK_ERROR(("front-end history is not contiguous from count %0d", first));
    return 1'b1;
  endfunction
endclass
