// =============================================================================
// sbk_kill_if.sv : kill broadcast from the scheduler
// =============================================================================

interface sbk_kill_if;
  import sbk_pkg::*;

  // One-cycle pulse. Work of job tag.ctx/tag.job whose bin is at least
  // tag.bin is dropped at frame granularity. whole_job also drops the
  // noise pass and every later bin of that job. The slots numbered tag.seq
  // to last_seq are the ones killed, and the range is empty when last_seq
  // is tag.seq - 1.
  logic                  valid;
  sbk_tag_t              tag;
  logic                  whole_job;
  logic [SLOT_SEQ_W-1:0] last_seq;

  modport source (
    output valid,
    output tag,
    output whole_job,
    output last_seq
  );

  modport sink (
    input valid,
    input tag,
    input whole_job,
    input last_seq
  );
endinterface
