// =============================================================================
// sbk_comb_planes.sv : plane buffer of 20 single-port RAMs
// =============================================================================

module sbk_comb_planes
  import sbk_pkg::*;
  import sbk_comb_pkg::*;
#(
  localparam int WR_PORTS = 2,
  localparam int WORD_W   = 2 * MANT_W
) (
  input logic clk,

  // writes, never on a noise pass
  input logic      [WR_PORTS-1:0]                  wr_fire,
  input logic      [WR_PORTS-1:0][PLANE_IDX_W-1:0] wr_plane,
  input logic      [WR_PORTS-1:0][    PHASE_W-1:0] wr_index,
  input sbk_cplx_t [WR_PORTS-1:0]                  wr_data,

  // one phase of every plane in use
  input  logic                      rd_valid,
  input  logic      [   PLANES-1:0] rd_mask,
  input  logic      [WIN_IDX_W-1:0] rd_index,
  output sbk_cplx_t [   PLANES-1:0] rd_data,

  // full-code-space banks of sums and pending blocks, one access per plane
  input logic [PLANES-1:0]                full_en,
  input logic [PLANES-1:0]                full_we,
  input logic [PLANES-1:0][WIN_IDX_W-1:0] full_addr,
  input logic [PLANES-1:0][   WORD_W-1:0] full_wdata
);

  logic                   write;
  logic                   port;
  logic [PLANE_IDX_W-1:0] plane;
  logic [  WIN_IDX_W-1:0] write_addr;
  logic [     WORD_W-1:0] write_word;

  // Windowed modes carry at most one window lag per cycle, so one port wins.
  assign write      = |wr_fire;
  assign port       = !wr_fire[0];
  assign plane      = wr_plane[port];
  assign write_addr = wr_index[port][WIN_IDX_W-1:0];
  assign write_word = wr_data[port];

  // The full-code-space path and the windowed modes never hold the planes at
  // the same time, because a full-code-space bin opens only once every other
  // bin has been read.
  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    logic                 plane_write;
    logic                 enable;
    logic                 write_enable;
    logic [WIN_IDX_W-1:0] addr;
    logic [   WORD_W-1:0] wdata;
    logic [   WORD_W-1:0] word;

    assign plane_write  = write && (plane == PLANE_IDX_W'(p));
    assign enable       = plane_write || (rd_valid && rd_mask[p]) || full_en[p];
    assign write_enable = plane_write || full_we[p];

    always_comb begin
      if (full_en[p]) begin
        addr  = full_addr[p];
        wdata = full_wdata[p];
      end else begin
        addr  = plane_write ? write_addr : rd_index;
        wdata = write_word;
      end
    end

    sbk_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(W_MAX)
    ) u_ram (
        .clk  (clk),
        .en   (enable),
        .we   (write_enable),
        .addr (addr),
        .wdata(wdata),
        .rdata(word)
    );

    assign rd_data[p] = word;
  end

endmodule
