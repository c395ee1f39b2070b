// =============================================================================
// sbk_kill_if.sv : kill broadcast from the scheduler
// =============================================================================

interface sbk_kill_if;
  import sbk_pkg::*;

  // One-cycle pulse. Work of job tag.ctx/tag.job whose bin is at least
  // tag.bin is dropped at frame granularity. whole_job also drops the
  // noise pass and every later bin of that job.
  logic     valid;
  sbk_tag_t tag;
  logic     whole_job;

  modport source (
    output valid,
    output tag,
    output whole_job
  );

  modport sink (
    input valid,
    input tag,
    input whole_job
  );
endinterface
