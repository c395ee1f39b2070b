// =============================================================================
// sbk_stream_fifo.sv : small register FIFO
// =============================================================================

module sbk_stream_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     push,
  input  logic [WIDTH-1:0]         push_data,
  input  logic                     pop,
  output logic [WIDTH-1:0]         pop_data,
  output logic                     empty,
  output logic                     full
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] entries [DEPTH];
  logic [PTR_W:0]   write_ptr;
  logic [PTR_W:0]   read_ptr;

  assign empty    = write_ptr == read_ptr;
  assign full     = (write_ptr[PTR_W] != read_ptr[PTR_W])
                 && (write_ptr[PTR_W-1:0] == read_ptr[PTR_W-1:0]);
  assign pop_data = entries[read_ptr[PTR_W-1:0]];

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (push) write_ptr <= write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr + 1'b1;
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr[PTR_W-1:0]] <= push_data;
  end

endmodule
