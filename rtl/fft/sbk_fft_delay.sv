// =============================================================================
// sbk_fft_delay.sv : delay line of one SDF stage
// =============================================================================

module sbk_fft_delay
  import sbk_fft_pkg::*;
#(
  parameter int DEPTH = 4,
  parameter int WIDTH = LANES_W
) (
  input  logic             clk,
  // The shift-register form holds no control state and leaves rst_n unused.
  // verilator lint_off UNUSEDSIGNAL
  input  logic             rst_n,
  // verilator lint_on UNUSEDSIGNAL
  input  logic             advance,
  input  logic [WIDTH-1:0] in_data,
  output logic [WIDTH-1:0] out_data
);

  // out_data during a step equals in_data of DEPTH steps before.

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    // =========================================================================
    // Shift register
    // =========================================================================

    logic [WIDTH-1:0] line_q[DEPTH];

    always_ff @(posedge clk) begin
      if (advance) begin
        line_q[0] <= in_data;
        for (int i = 1; i < DEPTH; i++) line_q[i] <= line_q[i-1];
      end
    end

    assign out_data = line_q[DEPTH-1];

  end else begin : g_ram
    // =========================================================================
    // Single-port RAM holding two entries a word
    // =========================================================================

    // Even steps write the pair collected over the two steps before, odd
    // steps read the pair needed from three steps later. Each step makes one
    // access, so the single-port macros suffice.

    localparam int PAIRS = DEPTH / 2;
    localparam int STEP_W = $clog2(DEPTH);
    localparam int PAIR_W = $clog2(PAIRS);
    localparam int WORD_W = 2 * WIDTH;

    logic [STEP_W-1:0] step_q;
    logic [PAIR_W-1:0] pair;
    logic [PAIR_W-1:0] address;
    logic              write;
    logic [ WIDTH-1:0] low_q;
    logic [ WIDTH-1:0] high_q;
    logic [WORD_W-1:0] read_word;
    logic [WORD_W-1:0] held_q;
    logic [WORD_W-1:0] word;
    logic              advanced_q;
    logic [ WIDTH-1:0] out_q;

    // Step counter and address
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        step_q <= '0;
      end else if (advance) begin
        step_q <= step_q + 1'b1;
      end
    end

    assign write   = !step_q[0];
    assign pair    = step_q[STEP_W-1:1];
    assign address = write ? pair - 1'b1 : pair + PAIR_W'(2);

    // Input pair
    always_ff @(posedge clk) begin
      if (advance) begin
        if (write) low_q <= in_data;
        else high_q <= in_data;
      end
    end

    sbk_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(PAIRS)
    ) u_ram (
      .clk  (clk),
      .en   (advance),
      .we   (write),
      .addr (address),
      .wdata({high_q, low_q}),
      .rdata(read_word)
    );

    // Stall recovery
    //
    // The RAM returns each read two clocks later, stall or not, so after a
    // stalled cycle its output is one step ahead. The word seen in the cycle
    // after each step is kept and used when a step follows a stall.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        advanced_q <= 1'b0;
      end else begin
        advanced_q <= advance;
      end
    end

    always_ff @(posedge clk) begin
      if (advanced_q) held_q <= read_word;
    end

    assign word = advanced_q ? read_word : held_q;

    // Output entry
    always_ff @(posedge clk) begin
      if (advance) out_q <= write ? word[WIDTH+:WIDTH] : word[0+:WIDTH];
    end

    assign out_data = out_q;

  end

endmodule
