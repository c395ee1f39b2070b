// =============================================================================
// sbk_ram_tp.sv : one-read one-write RAM wrapper
// =============================================================================

module sbk_ram_tp #(
  parameter int WIDTH = 36,
  parameter int DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     wr_en,
  input  logic [$clog2(DEPTH)-1:0] wr_addr,
  input  logic [WIDTH-1:0]         wr_data,
  input  logic                     rd_en,
  input  logic [$clog2(DEPTH)-1:0] rd_addr,
  output logic [WIDTH-1:0]         rd_data
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int ADDR_W        = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  localparam int MACRO_128X64  = 0;
  localparam int MACRO_64X64   = 1;
  localparam int MACRO_32X46   = 2;

  // The macro choice runs only in localparam initialisers, so its lines never
  // execute in simulation and are left out of the coverage figures.
  // verilator coverage_off
  function automatic int macro_depth(input int kind);
    case (kind)
      MACRO_128X64: return 128;
      MACRO_64X64:  return 64;
      default:      return 32;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      MACRO_128X64: return 64;
      MACRO_64X64:  return 64;
      default:      return 46;
    endcase
  endfunction

  // Footprint of the LEF outline plus a 2 um halo on each side, in 0.01 um^2
  function automatic int macro_area(input int kind);
    case (kind)
      MACRO_128X64: return 46474;
      MACRO_64X64:  return 39552;
      default:      return 20966;
    endcase
  endfunction

  function automatic int macro_tiles(input int kind);
    int rows;
    int cols;
    rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return rows * cols;
  endfunction

  // Smallest total footprint, ties go to the first kind
  function automatic int best_macro();
    int best;
    best = 0;
    for (int kind = 1; kind <= MACRO_32X46; kind++) begin
      if (macro_tiles(kind) * macro_area(kind) < macro_tiles(best) * macro_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction
  // verilator coverage_on

  localparam int MACRO         = best_macro();
  localparam int MACRO_DEPTH   = macro_depth(MACRO);
  localparam int MACRO_WIDTH   = macro_width(MACRO);
  localparam int MACRO_ADDR_W  = $clog2(MACRO_DEPTH);
  localparam int ROWS          = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS          = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int PADDED_W      = COLS * MACRO_WIDTH;
  localparam int ROW_W         = (ADDR_W > MACRO_ADDR_W) ? ADDR_W - MACRO_ADDR_W : 1;
  localparam int WIDE_ADDR_W   = MACRO_ADDR_W + ROW_W;
  localparam int ROW_SLOTS     = 1 << ROW_W;

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops

    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem [DEPTH];
    logic [WIDTH-1:0] array_q;

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
      if (rd_en) array_q <= mem[rd_addr];
    end

    // output register
    always_ff @(posedge clk) rd_data <= array_q;

  end else begin : g_macros

    // =========================================================================
    // Register-file macros, tiled in depth and width
    // =========================================================================

    logic [WIDE_ADDR_W-1:0]             wide_wr_addr;
    logic [WIDE_ADDR_W-1:0]             wide_rd_addr;
    logic [ROW_W-1:0]                   wr_row;
    logic [ROW_W-1:0]                   rd_row;
    logic [PADDED_W-1:0]                padded_wr_data;
    logic [ROW_SLOTS-1:0][PADDED_W-1:0] row_rd_data;
    logic                               read_q;
    logic [ROW_W-1:0]                   rd_row_q;

    always_comb begin
      wide_wr_addr               = '0;
      wide_wr_addr[ADDR_W-1:0]   = wr_addr;
      wide_rd_addr               = '0;
      wide_rd_addr[ADDR_W-1:0]   = rd_addr;
      padded_wr_data             = '0;
      padded_wr_data[WIDTH-1:0]  = wr_data;
    end

    assign wr_row = wide_wr_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];
    assign rd_row = wide_rd_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];

    // Rows past the last macro read as zero, so the row select has no hole
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_rd_data[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row

      logic wr_select;
      logic rd_select;

      assign wr_select = wr_en && (wr_row == ROW_W'(r));
      assign rd_select = rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          MACRO_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .wclk      (clk),
              .wen_in    (wr_select),
              .waddr_in  (wide_wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in  (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in  ({MACRO_WIDTH{1'b1}}),
              .rclk      (clk),
              .ren_in    (rd_select),
              .raddr_in  (wide_rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out (row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          MACRO_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
              .wclk      (clk),
              .wen_in    (wr_select),
              .waddr_in  (wide_wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in  (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in  ({MACRO_WIDTH{1'b1}}),
              .rclk      (clk),
              .ren_in    (rd_select),
              .raddr_in  (wide_rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out (row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default: begin : g_32x46
            fakeregfile_32x46 u_macro (
              .wclk      (clk),
              .wen_in    (wr_select),
              .waddr_in  (wide_wr_addr[MACRO_ADDR_W-1:0]),
              .wdata_in  (padded_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in  ({MACRO_WIDTH{1'b1}}),
              .rclk      (clk),
              .ren_in    (rd_select),
              .raddr_in  (wide_rd_addr[MACRO_ADDR_W-1:0]),
              .rdata_out (row_rd_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end

    end

    // Row select and output register
    //
    // The output register loads only in the cycle after a read, so nothing
    // depends on what a macro drives after an idle cycle.
    always_ff @(posedge clk) begin
      read_q <= rd_en;
      if (rd_en) rd_row_q <= rd_row;
    end

    always_ff @(posedge clk) begin
      if (read_q) rd_data <= row_rd_data[rd_row_q][WIDTH-1:0];
    end

  end

endmodule
