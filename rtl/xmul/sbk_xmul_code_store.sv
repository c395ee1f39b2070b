// =============================================================================
// sbk_xmul_code_store.sv : code-chip store and secondary codes
// =============================================================================

module sbk_xmul_code_store
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
(
  input logic clk,
  input logic rst_n,

  sbk_code_if.xmul code,

  // replica reads
  input  logic                   chip_hold,
  output logic                   chip_idle,
  input  logic                   read_en,
  input  logic [CHIP_ADDR_W-1:0] read_row_even,
  input  logic [CHIP_ADDR_W-1:0] read_row_odd,
  output logic [           31:0] read_even,
  output logic [           31:0] read_odd,

  // secondary codes of the sets in use
  input  logic [ CODE_SET_W-1:0] data_set,
  input  logic [ CODE_SET_W-1:0] pilot_set,
  output logic [SECONDARY_W-1:0] data_code,
  output logic [SECONDARY_W-1:0] pilot_code,
  output logic [  SEC_LEN_W-1:0] data_len,
  output logic [  SEC_LEN_W-1:0] pilot_len
);

  localparam int SEC_WORDS = SECONDARY_W / 32;

  logic                   ready_q;
  logic                   write_q;
  logic                   write_odd_q;
  logic [CHIP_ADDR_W-1:0] write_row_q;
  logic [           31:0] write_data_q;

  logic [SECONDARY_W-1:0] secondary    [CODE_SETS];
  logic [  SEC_LEN_W-1:0] length       [CODE_SETS];

  logic                   accept;
  logic                   primary;

  // ===========================================================================
  // Write port
  // ===========================================================================

  assign code.ready = rst_n && ready_q;
  assign accept     = code.valid && ready_q;
  assign primary    = code.word < 9'(CHIP_WORDS);
  assign chip_idle  = !ready_q && !write_q;

  // The RAMs are single-port, so writes are refused while a replica frame
  // holds the store.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      write_q <= 1'b0;
    end else begin
      ready_q <= !chip_hold;
      write_q <= accept && primary;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && primary) begin
      write_odd_q  <= code.word[0];
      write_row_q  <= set_row(code.set) + CHIP_ADDR_W'(code.word[8:1]);
      write_data_q <= code.data;
    end
  end

  // ===========================================================================
  // Chip banks, even and odd words
  // ===========================================================================

  // Enables are held low in reset, because the replica feed's state is
  // random until the reset has been sampled.
  sbk_ram_sp #(
      .WIDTH(32),
      .DEPTH(CHIP_DEPTH)
  ) u_even (
    .clk  (clk),
    .en   (rst_n && ((write_q && !write_odd_q) || read_en)),
    .we   (write_q && !write_odd_q),
    .addr (write_q ? write_row_q : read_row_even),
    .wdata(write_data_q),
    .rdata(read_even)
  );

  sbk_ram_sp #(
      .WIDTH(32),
      .DEPTH(CHIP_DEPTH)
  ) u_odd (
    .clk  (clk),
    .en   (rst_n && ((write_q && write_odd_q) || read_en)),
    .we   (write_q && write_odd_q),
    .addr (write_q ? write_row_q : read_row_odd),
    .wdata(write_data_q),
    .rdata(read_odd)
  );

  // ===========================================================================
  // Secondary codes and lengths
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (accept && !primary) begin
      for (int w = 0; w < SEC_WORDS; w++) begin
        if (code.word == 9'(SEC_WORD0 + w)) secondary[code.set][32*w+:32] <= code.data;
      end
      if (code.word == 9'(SEC_LEN_WORD)) length[code.set] <= code.data[SEC_LEN_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    data_code  <= secondary[data_set];
    pilot_code <= secondary[pilot_set];
    data_len   <= length[data_set];
    pilot_len  <= length[pilot_set];
  end

endmodule
