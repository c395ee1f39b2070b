// =============================================================================
// sbk_plane_if.sv : plane writes and interlock, sequencer to combiner
// =============================================================================

interface sbk_plane_if;
  import sbk_pkg::*;

  localparam int WR_PORTS = 2;   // FFT output lanes 0 and 2 hold lags below N_P

  // bin header with its plane exponents, before the final plane's first write
  logic                                    hdr_valid;
  logic                                    hdr_ready;
  sbk_bin_hdr_t                            hdr;

  // plane writes in FFT output order
  logic                                    wr_ready;
  logic [WR_PORTS-1:0]                     wr_valid;
  logic [WR_PORTS-1:0][PLANE_IDX_W-1:0]    wr_plane;
  logic [WR_PORTS-1:0][PHASE_W-1:0]        wr_index;     // window index j
  sbk_cplx_t [WR_PORTS-1:0]                wr_data;
  logic [WR_PORTS-1:0]                     wr_final;     // last plane of the bin

  // frame of the writes, shared by both ports
  logic [EXP_W-1:0]                        wr_exponent;  // inverse output exponent
  logic [K_W-1:0]                          wr_block;
  logic                                    wr_first;     // first beat of the frame

  // bin end, after the last write of the bin
  logic                                    end_valid;
  logic                                    end_ready;
  sbk_tag_t                                end_tag;
  logic                                    end_overflow;
  logic                                    end_killed;

  // interlock, combiner to sequencer
  logic [PHASE_W:0]                        read_count;   // phases read, oldest open bin
  logic                                    read_all;     // no bin open in the combiner

  modport xmul (
    output hdr_valid,
    output hdr,
    input  hdr_ready,
    input  wr_ready,
    output wr_valid,
    output wr_plane,
    output wr_index,
    output wr_data,
    output wr_final,
    output wr_exponent,
    output wr_block,
    output wr_first,
    output end_valid,
    output end_tag,
    output end_overflow,
    output end_killed,
    input  end_ready,
    input  read_count,
    input  read_all
  );

  modport comb (
    input  hdr_valid,
    input  hdr,
    output hdr_ready,
    output wr_ready,
    input  wr_valid,
    input  wr_plane,
    input  wr_index,
    input  wr_data,
    input  wr_final,
    input  wr_exponent,
    input  wr_block,
    input  wr_first,
    input  end_valid,
    input  end_tag,
    input  end_overflow,
    input  end_killed,
    output end_ready,
    output read_count,
    output read_all
  );

  modport monitor (
    input hdr_valid,
    input hdr_ready,
    input hdr,
    input wr_ready,
    input wr_valid,
    input wr_plane,
    input wr_index,
    input wr_data,
    input wr_final,
    input wr_exponent,
    input wr_block,
    input wr_first,
    input end_valid,
    input end_ready,
    input end_tag,
    input end_overflow,
    input end_killed,
    input read_count,
    input read_all
  );
endinterface
