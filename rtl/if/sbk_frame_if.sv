// =============================================================================
// sbk_frame_if.sv : four-lane complex frame stream
// =============================================================================

interface sbk_frame_if;
  import sbk_pkg::*;

  logic                  valid;
  logic                  ready;
  sbk_cplx_t [LANES-1:0] data;         // lane l carries element 4c + l
  sbk_frame_hdr_t        hdr;
  logic                  first;        // first beat of a frame
  logic                  last;         // last beat of a frame
  logic                  overflow;     // FFT output, valid on the last beat

  modport source (
    output valid,
    output data,
    output hdr,
    output first,
    output last,
    output overflow,
    input  ready
  );

  modport sink (
    input  valid,
    input  data,
    input  hdr,
    input  first,
    input  last,
    input  overflow,
    output ready
  );

  modport monitor (
    input valid,
    input ready,
    input data,
    input hdr,
    input first,
    input last,
    input overflow
  );
endinterface
