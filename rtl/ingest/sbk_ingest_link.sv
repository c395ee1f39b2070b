// =============================================================================
// sbk_ingest_link.sv : reset request and acknowledge between clock domains
// =============================================================================

module sbk_ingest_link (
  input  logic clk,
  input  logic rst_n,
  input  logic fe_clk,
  input  logic fe_rst_n,
  output logic core_linked,
  output logic core_open,
  output logic core_fe_reset,
  output logic fe_open
);

  // Each side raises its request while in reset and keeps it until the
  // other side acknowledges, then waits for the acknowledge to fall. The
  // acknowledge follows the other side's request, so every reset of either
  // domain, however short, is seen by both. The front end links only after
  // the core has, so no sample older than the core's linked bit is stored.

  logic core_request;
  logic core_wait;
  logic core_ack;
  logic fe_request;
  logic fe_wait;
  logic fe_ack;
  logic fe_linked;
  logic core_link_next;
  logic core_fe_reset_held;

  logic fe_request_sync;
  logic fe_ack_sync;
  logic core_request_sync;
  logic core_ack_sync;
  logic core_linked_sync;
  logic fe_rst_n_q;

  // ===========================================================================
  // Crossings
  // ===========================================================================

  // The synchronizer into the front end takes the front-end reset through a
  // register. Synthesis estimates every path into its first stage against
  // the crossing's limit of one core period, also the path from the reset
  // port, whose input delay alone is far longer.
  always_ff @(posedge fe_clk) fe_rst_n_q <= fe_rst_n;

  sbk_sync #(
    .WIDTH(2)
  ) u_to_core (
    .clk   (clk),
    .rst_n (rst_n),
    .d     ({fe_request, fe_ack}),
    .q     ({fe_request_sync, fe_ack_sync})
  );

  sbk_sync #(
    .WIDTH(3)
  ) u_to_fe (
    .clk   (fe_clk),
    .rst_n (fe_rst_n_q),
    .d     ({core_request, core_ack, core_linked}),
    .q     ({core_request_sync, core_ack_sync, core_linked_sync})
  );

  // A reset of the other side closes the FIFO as soon as its request
  // arrives, which is before that side's zeroed pointer can, because the
  // pointers cross through one more stage than the requests.
  assign core_open = core_linked && !fe_request_sync;
  assign fe_open   = fe_linked && !core_request_sync;

  // ===========================================================================
  // Core side
  // ===========================================================================

  assign core_link_next = !core_request && !core_wait && !fe_request_sync && !core_ack;

  // A front-end reset is flagged from the cycle its request arrives until
  // the cycle before the core links again, and a core reset alone leaves
  // the flag low.
  assign core_fe_reset = fe_request_sync || (core_fe_reset_held && !core_link_next);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_request       <= 1'b1;
      core_wait          <= 1'b0;
      core_ack           <= 1'b0;
      core_linked        <= 1'b0;
      core_fe_reset_held <= 1'b0;
    end else begin
      core_ack <= fe_request_sync;
      if (core_request && fe_ack_sync) begin
        core_request <= 1'b0;
        core_wait    <= 1'b1;
      end else if (core_wait && !fe_ack_sync) begin
        core_wait <= 1'b0;
      end
      core_linked        <= core_link_next;
      core_fe_reset_held <= core_fe_reset;
    end
  end

  // ===========================================================================
  // Front-end side
  // ===========================================================================

  always_ff @(posedge fe_clk) begin
    if (!fe_rst_n) begin
      fe_request <= 1'b1;
      fe_wait    <= 1'b0;
      fe_ack     <= 1'b0;
      fe_linked  <= 1'b0;
    end else begin
      fe_ack <= core_request_sync;
      if (fe_request && core_ack_sync) begin
        fe_request <= 1'b0;
        fe_wait    <= 1'b1;
      end else if (fe_wait && !core_ack_sync) begin
        fe_wait <= 1'b0;
      end
      fe_linked <= !fe_request && !fe_wait && !core_request_sync && !fe_ack && core_linked_sync;
    end
  end

endmodule
