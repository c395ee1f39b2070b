// =============================================================================
// sbk_wipe_pkg.sv : wipe block state and lane widths
// =============================================================================

package sbk_wipe_pkg;
  import sbk_pkg::*;

  localparam int LANE_STEP_W  = RATE_W + 1;            // up to 3 r or 4 r
  localparam int FRAC_W       = RATE_FRAC_W;
  localparam int U_W          = 12;                    // interpolation phase
  localparam int Y_W          = 10;                    // interpolated value times 16
  localparam int TABLE_W      = 8;                     // NCO table index
  localparam int OFFSET_W     = 3;                     // lane sample offset
  localparam int ADVANCE_W    = 4;                     // samples per cycle
  localparam int CYCLE_W      = LOG2_N - 2;
  localparam int SLOT_W       = 2;                     // frame tracker slot

  // Start state of one block, as the position generator needs it
  typedef struct packed {
    sbk_tag_t                 tag;
    logic [K_W-1:0]           block;
    logic [FRAC_W-1:0]        frac;
    logic [NCO_W-1:0]         phase;
    logic [RATE_W-1:0]        rate;
    logic [LANE_STEP_W-1:0]   rate3;
    logic [NCO_W-1:0]         carrier;
    logic [NCO_W-1:0]         carrier3;
  } sbk_wipe_block_t;

  // One output cycle: lane offsets into the sample window, phases, table
  // indices and the window advance before the next cycle
  typedef struct packed {
    logic [SLOT_W-1:0]                   slot;
    logic                                first;
    logic                                last;
    logic [ADVANCE_W-1:0]                advance;
    logic [LANES-1:0][OFFSET_W-1:0]      offset;
    logic [LANES-1:0][U_W-1:0]           u;
    logic [LANES-1:0][TABLE_W-1:0]       angle;
  } sbk_wipe_step_t;

  // Work hit by a kill pulse. A kill that names the noise pass takes the
  // whole job, because every bin follows the noise pass.
  function automatic logic kill_hits(
    input sbk_tag_t kill_tag,
    input logic     whole_job,
    input sbk_tag_t tag
  );
    logic same_job;
    same_job = (tag.ctx == kill_tag.ctx) && (tag.job == kill_tag.job);
    if (whole_job || kill_tag.noise) return same_job;
    return same_job && !tag.noise && (tag.bin >= kill_tag.bin);
  endfunction

endpackage
