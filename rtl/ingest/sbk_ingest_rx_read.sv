// =============================================================================
// sbk_ingest_rx_read.sv : snapshot slot read-out for the wipe
// =============================================================================

module sbk_ingest_rx_read
  import sbk_pkg::*;
  import sbk_wipe_pkg::kill_hits;
#(
  parameter int SLOT_WORDS  = SLOT_SAMPLES / INGEST_BEAT,
  localparam int WORD_W     = $clog2(SLOT_WORDS)
) (
  input  logic                                   clk,
  input  logic                                   rst_n,

  // requests and kill
  input  logic                                   req_valid,
  input  sbk_tag_t                               req_tag,
  input  sbk_source_e                            req_source,
  input  logic [SNAP_IDX_W-1:0]                  req_first,
  input  logic [SNAP_IDX_W-1:0]                  req_count,
  output logic                                   req_ready,
  input  logic                                   kill_valid,
  input  sbk_tag_t                               kill_tag,
  input  logic                                   kill_whole_job,

  // slot reads, one slot a cycle
  input  logic [1:0]                             write_busy,
  output logic [1:0]                             read_en,
  output logic [WORD_W-1:0]                      read_addr,
  input  logic [1:0][INGEST_BEAT*2*SAMPLE_W-1:0] read_data,

  // sample beats
  output logic                                   beat_valid,
  input  logic                                   beat_ready,
  output sbk_tag_t                               beat_tag,
  output logic [INGEST_BEAT-1:0][2*SAMPLE_W-1:0] beat_samples,
  output logic [3:0]                             beat_count,
  output logic                                   beat_last
);

  localparam int BYTE_W      = 2 * SAMPLE_W;
  localparam int BEAT_BITS   = INGEST_BEAT * BYTE_W;
  localparam int OUT_DEPTH   = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam int INDEX_W     = SNAP_IDX_W + 1;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_INDEX,
    READ_WORD,
    READ_RUN
  } read_state_e;

  // ===========================================================================
  // Request register, killed while it waits or runs
  // ===========================================================================

  read_state_e             state;
  sbk_tag_t                current_tag;
  sbk_source_e             current_source;
  logic [SNAP_IDX_W-1:0]   current_first;
  logic [SNAP_IDX_W-1:0]   current_count;
  logic                    killed_q;
  logic                    killed_now;
  logic [INDEX_W-1:0]      sample_index;
  logic                    slot_select;
  logic [WORD_W-1:0]       word;
  logic [2:0]              offset;
  logic [SNAP_IDX_W-1:0]   remaining;
  logic [3:0]              take;
  logic                    take_last;
  logic                    credit;
  logic                    emit_data;
  logic                    emit_end;
  logic [OUT_COUNT_W-1:0]  occupancy;
  logic                    out_pop;

  assign killed_now = killed_q || (kill_valid && kill_hits(kill_tag, kill_whole_job, current_tag));
  assign req_ready  = rst_n && state == READ_IDLE;
  assign credit     = occupancy < OUT_COUNT_W'(OUT_DEPTH);

  always_comb begin
    logic [3:0] room;
    room      = 4'd8 - 4'(offset);
    take      = (remaining < SNAP_IDX_W'(room)) ? 4'(remaining) : room;
    take_last = remaining <= SNAP_IDX_W'(room);
  end

  assign emit_end  = state == READ_RUN && killed_now && credit;
  assign emit_data = state == READ_RUN && !killed_now && credit && !write_busy[slot_select];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= READ_IDLE;
      killed_q <= 1'b0;
    end else begin
      case (state)
        READ_IDLE: begin
          if (req_valid) begin
            killed_q <= kill_valid && kill_hits(kill_tag, kill_whole_job, req_tag);
            state    <= READ_INDEX;
          end
        end

        READ_INDEX: begin
          killed_q <= killed_now;
          state    <= READ_WORD;
        end

        READ_WORD: begin
          killed_q <= killed_now;
          state    <= READ_RUN;
        end

        READ_RUN: begin
          killed_q <= killed_now;
          if (emit_end || (emit_data && take_last)) state <= READ_IDLE;
        end

        default: state <= READ_IDLE;
      endcase
    end
  end

  // A joined snapshot is slot 0 followed by slot 1, so a request is placed
  // in one index space of both slots.
  always_ff @(posedge clk) begin
    case (state)
      READ_IDLE: begin
        current_tag    <= req_tag;
        current_source <= req_source;
        current_first  <= req_first;
        current_count  <= req_count;
      end

      READ_INDEX: begin
        sample_index <= INDEX_W'(current_first)
                      + ((current_source == SOURCE_SLOT1) ? INDEX_W'(SLOT_SAMPLES) : '0);
        remaining    <= current_count;
      end

      READ_WORD: begin
        logic [INDEX_W-4:0] word_index;
        logic [INDEX_W-3:0] above;
        word_index  = sample_index[INDEX_W-1:3];
        above       = {1'b0, word_index} - (INDEX_W - 2)'(SLOT_WORDS);
        slot_select <= !above[INDEX_W-3];
        word        <= above[INDEX_W-3] ? WORD_W'(word_index) : WORD_W'(above);
        offset      <= sample_index[2:0];
      end

      READ_RUN: begin
        if (emit_data) begin
          offset    <= '0;
          remaining <= remaining - SNAP_IDX_W'(take);
          if (word == WORD_W'(SLOT_WORDS - 1)) begin
            word        <= '0;
            slot_select <= 1'b1;
          end else begin
            word <= word + 1'b1;
          end
        end
      end

      default: ;
    endcase
  end

  assign read_en   = {emit_data && slot_select, emit_data && !slot_select};
  assign read_addr = word;

  // ===========================================================================
  // Beat assembly after the read latency
  // ===========================================================================

  logic [1:0]                 pipe_valid;
  logic [1:0]                 pipe_zero;
  logic [1:0]                 pipe_select;
  logic [1:0][2:0]            pipe_offset;
  logic [1:0][3:0]            pipe_take;
  logic [1:0]                 pipe_last;
  sbk_tag_t [1:0]             pipe_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[0], emit_data || emit_end};
  end

  always_ff @(posedge clk) begin
    pipe_zero   <= {pipe_zero[0], emit_end};
    pipe_select <= {pipe_select[0], slot_select};
    pipe_offset <= {pipe_offset[0], offset};
    pipe_take   <= {pipe_take[0], emit_end ? 4'd1 : take};
    pipe_last   <= {pipe_last[0], emit_end || take_last};
    pipe_tag    <= {pipe_tag[0], current_tag};
  end

  logic [BEAT_BITS-1:0] aligned;
  localparam int OUT_W = $bits(sbk_tag_t) + BEAT_BITS + 4 + 1;
  logic [OUT_W-1:0]           out_word;
  logic                       out_empty;
  logic                       out_full;

  assign aligned = pipe_zero[1] ? '0 : read_data[pipe_select[1]] >> (BYTE_W * 32'(pipe_offset[1]));

  sbk_stream_fifo #(
    .WIDTH (OUT_W),
    .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (pipe_valid[1] && !out_full),
    .push_data ({pipe_tag[1], aligned, pipe_take[1], pipe_last[1]}),
    .pop       (out_pop),
    .pop_data  (out_word),
    .empty     (out_empty),
    .full      (out_full)
  );

  assign beat_valid = !out_empty;
  assign {beat_tag, beat_samples, beat_count, beat_last} = out_word;
  assign out_pop = beat_valid && beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) occupancy <= '0;
    else occupancy <= occupancy + OUT_COUNT_W'(emit_data || emit_end) - OUT_COUNT_W'(out_pop);
  end

endmodule
