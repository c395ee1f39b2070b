// =============================================================================
// sbk_snap_if.sv : snapshot read requests and sample beats
// =============================================================================

interface sbk_snap_if;
  import sbk_pkg::*;

  // read request, wipe to ingest
  logic                                 req_valid;
  logic                                 req_ready;
  sbk_read_req_t                        req;

  // sample beats in snapshot order, ingest to wipe
  logic                                 beat_valid;
  logic                                 beat_ready;
  sbk_tag_t                             beat_tag;
  logic [INGEST_BEAT-1:0][2*SAMPLE_W-1:0] beat_samples;   // {Q, I} per sample
  logic [3:0]                           beat_count;       // 1 to 8 samples
  logic                                 beat_last;
  logic                                 beat_error;       // AXI read error

  modport wipe (
    output req_valid,
    output req,
    input  req_ready,
    input  beat_valid,
    input  beat_tag,
    input  beat_samples,
    input  beat_count,
    input  beat_last,
    input  beat_error,
    output beat_ready
  );

  modport ingest (
    input  req_valid,
    input  req,
    output req_ready,
    output beat_valid,
    output beat_tag,
    output beat_samples,
    output beat_count,
    output beat_last,
    output beat_error,
    input  beat_ready
  );

  modport monitor (
    input req_valid,
    input req_ready,
    input req,
    input beat_valid,
    input beat_ready,
    input beat_tag,
    input beat_samples,
    input beat_count,
    input beat_last,
    input beat_error
  );
endinterface
