// =============================================================================
// sbk_xmul_frame_queue.sv : frames inside the FFT, in order
// =============================================================================

module sbk_xmul_frame_queue
  import sbk_pkg::*;
  import sbk_xmul_pkg::*;
#(
    parameter int DEPTH = 8
) (
  input logic clk,
  input logic rst_n,

  input  logic           push,
  input  sbk_out_frame_t push_frame,
  input  logic           pop,
  output sbk_out_frame_t head,
  output logic           empty,
  output logic           full,

  sbk_kill_if.sink kill
);

  localparam int PTR_W = $clog2(DEPTH);

  sbk_out_frame_t entries[DEPTH];
  logic [PTR_W:0] write_ptr;
  logic [PTR_W:0] read_ptr;

  assign empty = write_ptr == read_ptr;
  assign full  = (write_ptr[PTR_W] != read_ptr[PTR_W])
              && (write_ptr[PTR_W-1:0] == read_ptr[PTR_W-1:0]);
  assign head = entries[read_ptr[PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  // Every queued frame of killed work is marked, the one at the head too.
  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (kill.valid && kill_hits(kill.tag, kill.whole_job, entries[e].tag)) begin
        entries[e].killed <= 1'b1;
      end
    end
    if (push) begin
      entries[write_ptr[PTR_W-1:0]] <= push_frame;
      entries[write_ptr[PTR_W-1:0]].killed <= push_frame.killed || (kill.valid && kill_hits(
          kill.tag, kill.whole_job, push_frame.tag
      ));
    end
  end

endmodule
