// =============================================================================
// sbk_regs_park.sv : parked record of each context
// =============================================================================

module sbk_regs_park
  import sbk_pkg::*;
(
    input  logic                    clk,
    input  logic                    take,
    input  logic        [CTX_W-1:0] take_ctx,
    input  sbk_record_t             take_record,
    input  logic        [CTX_W-1:0] read_ctx,
    output sbk_record_t             read_record
);

  sbk_record_t [CTX-1:0] record;

  // Data only, meaningful while the context's parked flag is set
  always_ff @(posedge clk) begin
    if (take) record[take_ctx] <= take_record;
  end

  assign read_record = record[read_ctx];

endmodule
