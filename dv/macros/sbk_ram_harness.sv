// =============================================================================
// sbk_ram_harness.sv : random traffic and reference for one RAM wrapper
// =============================================================================

module sbk_ram_harness #(
  parameter int WIDTH          = 36,
  parameter int DEPTH          = 256,
  parameter bit TWO_PORT       = 1'b0,
  parameter int EXPECTED_MACRO = -1,    // -1 for a flop array
  parameter int OPERATIONS     = 4000
) (
  input  logic clk,
  output logic done,
  output int   errors
);

  localparam int ADDR_W        = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USES_MACROS   = WIDTH * DEPTH > FLOP_MAX_BITS;

  // ===========================================================================
  // Wrapper under test
  // ===========================================================================

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0]  wdata;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  rdata;
  int                chosen_macro;

  if (TWO_PORT) begin : g_tp
    sbk_ram_tp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_ram (
      .clk     (clk),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wdata),
      .rd_en   (rd_en),
      .rd_addr (rd_addr),
      .rd_data (rdata)
    );
    assign chosen_macro = USES_MACROS ? u_ram.MACRO : -1;
  end else begin : g_sp
    sbk_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_ram (
      .clk   (clk),
      .en    (en),
      .we    (we),
      .addr  (addr),
      .wdata (wdata),
      .rdata (rdata)
    );
    assign chosen_macro = USES_MACROS ? u_ram.MACRO : -1;
  end

  // ===========================================================================
  // Reference
  // ===========================================================================

  logic [WIDTH-1:0] model    [DEPTH];
  logic [WIDTH-1:0] latest;
  logic [WIDTH-1:0] shown;
  bit               latest_known;
  bit               shown_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = {word, $urandom()};
    return word;
  endfunction

  // Addresses near row edges and the ends are drawn more often
  function automatic logic [ADDR_W-1:0] random_address();
    int pick;
    pick = $urandom_range(0, 3);
    case (pick)
      0:       return ADDR_W'(0);
      1:       return ADDR_W'(DEPTH - 1);
      default: return ADDR_W'($urandom_range(0, DEPTH - 1));
    endcase
  endfunction

  task automatic idle();
    en      = 1'b0;
    we      = 1'b0;
    addr    = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    rd_en   = 1'b0;
    rd_addr = '0;
    wdata   = '0;
  endtask

  // One cycle: check the visible word, drive, then update the reference
  task automatic cycle(input bit do_read, input bit do_write);
    @(negedge clk);
    if (shown_known && rdata !== shown) begin
      errors++;
      if (errors <= 5) begin
        $error("%m: read data %h, expected %h", rdata, shown);
      end
    end

    idle();
    wdata = random_word();
    if (TWO_PORT) begin
      wr_en   = do_write;
      rd_en   = do_read;
      wr_addr = random_address();
      rd_addr = random_address();
      if (USES_MACROS && do_read && do_write && rd_addr == wr_addr) begin
        rd_addr = (rd_addr == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr + 1'b1;
      end
    end else begin
      en   = do_read || do_write;
      we   = do_write;
      addr = random_address();
    end

    @(posedge clk);
    shown       = latest;
    shown_known = latest_known;
    if (TWO_PORT) begin
      if (do_read) begin
        latest       = model[rd_addr];
        latest_known = 1'b1;
      end
      if (do_write) model[wr_addr] = wdata;
    end else begin
      if (do_read && !do_write) begin
        latest       = model[addr];
        latest_known = 1'b1;
      end
      if (do_write) model[addr] = wdata;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    done         = 1'b0;
    errors       = 0;
    latest_known = 1'b0;
    shown_known  = 1'b0;
    idle();

    if (chosen_macro != EXPECTED_MACRO) begin
      errors++;
      $error("%m: macro kind %0d, expected %0d", chosen_macro, EXPECTED_MACRO);
    end

    // fill every word
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      idle();
      wdata = random_word();
      if (TWO_PORT) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(a);
      end else begin
        en   = 1'b1;
        we   = 1'b1;
        addr = ADDR_W'(a);
      end
      @(posedge clk);
      model[a] = wdata;
    end

    // random reads and writes, with idle gaps
    for (int op = 0; op < OPERATIONS; op++) begin
      cycle($urandom_range(0, 2) != 0, $urandom_range(0, 1) == 1);
    end

    // drain
    repeat (3) cycle(1'b0, 1'b0);
    done = 1'b1;
  end

endmodule
