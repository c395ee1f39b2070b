// =============================================================================
// sbk_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module sbk_ram_sp #(
  parameter int WIDTH = 36,
  parameter int DEPTH = 2048
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [WIDTH-1:0]         wdata,
  output logic [WIDTH-1:0]         rdata
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int ADDR_W        = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;

  localparam int MACRO_2048X39 = 0;
  localparam int MACRO_256X256 = 1;
  localparam int MACRO_64X256  = 2;
  localparam int MACRO_256X32  = 3;
  localparam int MACRO_128X64  = 4;

  // The macro choice runs only in localparam initialisers, so its lines never
  // execute in simulation and are left out of the coverage figures.
  // verilator coverage_off
  function automatic int macro_depth(input int kind);
    case (kind)
      MACRO_2048X39: return 2048;
      MACRO_256X256: return 256;
      MACRO_64X256:  return 64;
      MACRO_256X32:  return 256;
      default:       return 128;
    endcase
  endfunction

  function automatic int macro_width(input int kind);
    case (kind)
      MACRO_2048X39: return 39;
      MACRO_256X256: return 256;
      MACRO_64X256:  return 256;
      MACRO_256X32:  return 32;
      default:       return 64;
    endcase
  endfunction

  // Footprint of the LEF outline plus a 2 um halo on each side, in 0.01 um^2
  function automatic int macro_area(input int kind);
    case (kind)
      MACRO_2048X39: return 415070;
      MACRO_256X256: return 327800;
      MACRO_64X256:  return 189230;
      MACRO_256X32:  return 56856;
      default:       return 53043;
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
    for (int kind = 1; kind <= MACRO_128X64; kind++) begin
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
      if (en) begin
        if (we) mem[addr] <= wdata;
        else    array_q   <= mem[addr];
      end
    end

    // output register
    always_ff @(posedge clk) rdata <= array_q;

  end else begin : g_macros

    // =========================================================================
    // Macro array, tiled in depth and width
    // =========================================================================

    logic [WIDE_ADDR_W-1:0]             wide_addr;
    logic [ROW_W-1:0]                   row;
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [PADDED_W-1:0]                padded_wdata;
    logic [ROW_SLOTS-1:0][PADDED_W-1:0] row_rdata;
    logic                               read_q;
    logic [ROW_W-1:0]                   row_q;

    always_comb begin
      wide_addr               = '0;
      wide_addr[ADDR_W-1:0]   = addr;
      padded_wdata            = '0;
      padded_wdata[WIDTH-1:0] = wdata;
    end

    assign row        = wide_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];
    assign macro_addr = wide_addr[MACRO_ADDR_W-1:0];

    // Rows past the last macro read as zero, so the row select has no hole
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_unused_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row

      logic select;

      assign select = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (MACRO)
          MACRO_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
              .clk     (clk),
              .ce_in   (select),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out  (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
              .clk     (clk),
              .ce_in   (select),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out  (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          MACRO_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
              .clk     (clk),
              .ce_in   (select),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out  (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
              .clk     (clk),
              .ce_in   (select),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out  (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default: begin : g_128x64
            fakeram7_128x64 u_macro (
              .clk     (clk),
              .ce_in   (select),
              .we_in   (we),
              .addr_in (macro_addr),
              .wd_in   (padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out  (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end

    end

    // Row select and output register
    //
    // The output register loads only in the cycle after a read, so nothing
    // depends on what a macro drives after a write or an idle cycle.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) row_q <= row;
    end

    always_ff @(posedge clk) begin
      if (read_q) rdata <= row_rdata[row_q][WIDTH-1:0];
    end

  end

endmodule
