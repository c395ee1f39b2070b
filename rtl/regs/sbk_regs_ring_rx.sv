// =============================================================================
// sbk_regs_ring_rx.sv : on-chip result rings
// =============================================================================

module sbk_regs_ring_rx
  import sbk_pkg::*;
  import sbk_regs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic [           CTX_W-1:0]       ctx,
    input  logic [RING_RX_LOG2_MAX-1:0]       entry,
    input  logic [    RECORD_WORDS-1:0][31:0] words,
    output logic                              idle,
    output logic                              done,
    input  logic                              read_valid,
    input  logic [  RING_RX_ADDR_W-1:0]       read_addr,
    output logic [                31:0]       read_data
);

  localparam int RAM_DEPTH = 1 << RING_RX_ADDR_W;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_BUSY,
    FILL_DONE
  } fill_state_e;

  // ===========================================================================
  // Record fill
  // ===========================================================================

  // One word is staged ahead of the RAM port. An APB read takes the port for
  // a cycle and the staged word waits, so reads have a fixed latency.
  fill_state_e                        state;
  logic                               loading;
  logic        [ RING_WORD_IDX_W-1:0] fill_index;
  logic        [           CTX_W-1:0] fill_ctx;
  logic        [RING_RX_LOG2_MAX-1:0] fill_entry;
  logic                               stage_valid;
  logic                               stage_last;
  logic        [  RING_RX_ADDR_W-1:0] stage_addr;
  logic        [                31:0] stage_word;
  logic                               write_fire;
  logic                               load;

  assign write_fire = stage_valid && !read_valid;
  assign load       = loading && (!stage_valid || write_fire);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= FILL_IDLE;
      loading     <= 1'b0;
      fill_index  <= '0;
      fill_ctx    <= '0;
      fill_entry  <= '0;
      stage_valid <= 1'b0;
      stage_last  <= 1'b0;
      stage_addr  <= '0;
      stage_word  <= '0;
    end else begin
      case (state)
        FILL_IDLE: begin
          // The entry is taken every idle cycle, so only the state waits
          // on the start decision
          fill_index <= '0;
          fill_ctx   <= ctx;
          fill_entry <= entry;
          if (start) begin
            state   <= FILL_BUSY;
            loading <= 1'b1;
          end
        end

        FILL_BUSY: begin
          if (write_fire && stage_last) state <= FILL_DONE;
        end

        default: state <= FILL_IDLE;
      endcase

      if (load) begin
        stage_valid <= 1'b1;
        stage_last  <= fill_index == RING_WORD_IDX_W'(RECORD_WORDS - 1);
        stage_addr  <= {fill_ctx, fill_entry, fill_index};
        stage_word  <= words[fill_index];
        fill_index  <= fill_index + 1'b1;
        if (fill_index == RING_WORD_IDX_W'(RECORD_WORDS - 1)) loading <= 1'b0;
      end else if (write_fire) begin
        stage_valid <= 1'b0;
        stage_last  <= 1'b0;
      end
    end
  end

  assign idle = state == FILL_IDLE;
  assign done = state == FILL_DONE;

  // ===========================================================================
  // Ring RAM
  // ===========================================================================

  logic                      ram_en;
  logic                      ram_we;
  logic [RING_RX_ADDR_W-1:0] ram_addr;

  assign ram_en   = read_valid || stage_valid;
  assign ram_we   = !read_valid;
  assign ram_addr = read_valid ? read_addr : stage_addr;

  sbk_ram_sp #(
      .WIDTH(32),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(stage_word),
      .rdata(read_data)
  );

endmodule
