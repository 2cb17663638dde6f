module bfs_cdc_handshake #(
    parameter type payload_t = logic [7:0]
) (
    input  logic     src_clk,
    // the assertions read this reset in disable iff only
    /* verilator lint_off SYNCASYNCNET */
    input  logic     src_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     src_valid_i,
    output logic     src_ready_o,
    input  payload_t src_payload_i,
    input  logic     dst_clk,
    // the assertions read this reset in disable iff only
    /* verilator lint_off SYNCASYNCNET */
    input  logic     dst_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic     dst_accept_i,
    output logic     dst_valid_o,
    output payload_t dst_payload_o,
    output logic     dst_dropped_o
);

  localparam int unsigned SOURCE_VIEW_WIDTH = 3;
  localparam int unsigned DESTINATION_VIEW_WIDTH = 2;
  localparam int unsigned SYNC_DEPTH = 2;

  // restart and acknowledge pending, destination not idle
  localparam logic [SOURCE_VIEW_WIDTH-1:0] SOURCE_VIEW_RESET = 3'b110;

  logic                                  request_q;
  payload_t                              hold_q;
  logic                                  restart_q;
  logic                                  acknowledge_q;
  logic                                  idle_q;
  logic     [     SOURCE_VIEW_WIDTH-1:0] src_view;
  logic     [DESTINATION_VIEW_WIDTH-1:0] dst_view;
  logic                                  src_restart_seen;
  logic                                  src_acknowledge_seen;
  logic                                  src_idle_seen;
  logic                                  dst_restart_seen;
  logic                                  dst_request_seen;

  // source side
  bfs_sync_cell #(
      .WIDTH(SOURCE_VIEW_WIDTH),
      .RESET_VALUE(SOURCE_VIEW_RESET)
  ) u_src_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d_i  ({restart_q, acknowledge_q, idle_q}),
      .q_o  (src_view)
  );

  assign {src_restart_seen, src_acknowledge_seen, src_idle_seen} = src_view;
  assign src_ready_o = !request_q && !src_restart_seen && !src_acknowledge_seen && src_idle_seen;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      request_q <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      request_q <= 1'b1;
    end else if (request_q && src_acknowledge_seen) begin
      request_q <= 1'b0;
    end
  end

  // The hold register is left out of the source reset on purpose. A request
  // cut short by that reset may still be taken by the destination, which
  // must then read the old payload and not a cleared one.
  always_ff @(posedge src_clk) begin
    if (src_valid_i && src_ready_o) begin
      hold_q <= src_payload_i;
    end
  end

  // Set by a source reset and cleared from the destination clock. The source
  // waits for it to fall, which takes more than two destination edges, so a
  // request cut by the reset has been taken or missed for good before the
  // source may load the hold register again.
  logic                  restart_clear;
  logic [SYNC_DEPTH-1:0] restart_hold_q;

  always_ff @(posedge dst_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      restart_q <= 1'b1;
    end else if (restart_clear) begin
      restart_q <= 1'b0;
    end
  end

  // After a clear the synchronizer still holds samples from before it, and a
  // second source reset may already have set the flag again. Those samples
  // are skipped so that only a fresh sample clears the flag.
  assign restart_clear = dst_restart_seen && !(|restart_hold_q);

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      restart_hold_q <= '0;
    end else if (restart_clear) begin
      restart_hold_q <= '1;
    end else begin
      restart_hold_q <= restart_hold_q >> 1;
    end
  end

  // destination side
  logic     [SYNC_DEPTH-1:0] settle_q;
  logic                      settled;
  logic                      seen_low_q;
  logic                      valid_q;
  logic                      dropped_q;
  payload_t                  payload_q;
  logic                      take;
  logic                      deliver;
  logic                      release_low;
  logic                      acknowledge_next;
  logic                      seen_low_next;

  bfs_sync_cell #(
      .WIDTH(DESTINATION_VIEW_WIDTH),
      .RESET_VALUE('0)
  ) u_dst_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d_i  ({restart_q, request_q}),
      .q_o  (dst_view)
  );

  assign {dst_restart_seen, dst_request_seen} = dst_view;

  // the synchronizer shows real samples only once it has refilled
  assign settled = settle_q[SYNC_DEPTH-1];
  assign take = settled && !acknowledge_q && dst_request_seen;
  assign deliver = take && seen_low_q && dst_accept_i;
  assign release_low = settled && !dst_request_seen;
  assign acknowledge_next = take || (acknowledge_q && !release_low);
  assign seen_low_next = seen_low_q || release_low;

  // Acknowledge and idle reach the source through one synchronizer. A sample
  // caught while both change shows both set or both clear, which the source
  // reads as taken or as busy, and both are true at that moment. A reset
  // clears both, and idle rises only once the request was seen low after it.
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      settle_q <= '0;
      seen_low_q <= 1'b0;
      acknowledge_q <= 1'b0;
      idle_q <= 1'b0;
      valid_q <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      settle_q <= {settle_q[SYNC_DEPTH-2:0], 1'b1};
      seen_low_q <= seen_low_next;
      acknowledge_q <= acknowledge_next;
      idle_q <= seen_low_next && !acknowledge_next;
      valid_q <= deliver;
      dropped_q <= take && !deliver;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (deliver) begin
      payload_q <= hold_q;
    end
  end

  assign dst_valid_o   = valid_q;
  assign dst_payload_o = payload_q;
  assign dst_dropped_o = dropped_q;

`ifndef SYNTHESIS
  logic     request_last_q;
  logic     src_idle_last_q;
  payload_t hold_last_q;
  logic     acknowledge_last_q;
  logic     request_seen_last_q;
  logic     valid_last_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      request_last_q  <= 1'b0;
      src_idle_last_q <= 1'b0;
    end else begin
      request_last_q  <= request_q;
      src_idle_last_q <= !src_restart_seen && !src_acknowledge_seen && src_idle_seen;
    end
  end

  always_ff @(posedge src_clk) begin
    hold_last_q <= hold_q;
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      acknowledge_last_q <= 1'b0;
      request_seen_last_q <= 1'b0;
      valid_last_q <= 1'b0;
    end else begin
      acknowledge_last_q <= acknowledge_q;
      request_seen_last_q <= dst_request_seen;
      valid_last_q <= valid_q;
    end
  end

  payload_stable_while_requested :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      request_q && request_last_q |-> hold_q == hold_last_q);

  request_after_handshake_done :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      request_q && !request_last_q |-> src_idle_last_q);

  acknowledge_follows_request :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
      acknowledge_q && !acknowledge_last_q |-> request_seen_last_q);

  valid_is_one_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid_o |-> !valid_last_q);

  valid_or_dropped :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !(dst_valid_o && dst_dropped_o));

  // Send numbers for the checks below. They must survive a reset of either
  // side, so they start from an initial block and no reset touches them.
  int unsigned sent_count_q;
  int unsigned hold_index_q;
  int unsigned payload_index_q;
  int unsigned delivered_index_q;
  int unsigned resolved_index_q;
  int unsigned destination_resets_q;
  int unsigned resets_at_send_q;
  logic        source_clean_q;

  initial begin
    sent_count_q = 0;
    hold_index_q = 0;
    payload_index_q = 0;
    delivered_index_q = 0;
    resolved_index_q = 0;
    destination_resets_q = 0;
    resets_at_send_q = 0;
  end

  always @(posedge src_clk) begin
    if (src_valid_i && src_ready_o) begin
      sent_count_q <= sent_count_q + 1;
      hold_index_q <= sent_count_q + 1;
      resets_at_send_q <= destination_resets_q;
    end
  end

  always @(negedge dst_rst_n) begin
    destination_resets_q <= destination_resets_q + 1;
  end

  always @(posedge dst_clk) begin
    if (deliver) payload_index_q <= hold_index_q;
    if (take) resolved_index_q <= hold_index_q;
    if (dst_valid_o && dst_rst_n) delivered_index_q <= payload_index_q;
  end

  // no reset of the source since its last send
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      source_clean_q <= 1'b0;
    end else if (src_valid_i && src_ready_o) begin
      source_clean_q <= 1'b1;
    end
  end

  // delivered at most once, in order, never invented
  delivered_in_order_a :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
      dst_valid_o |-> payload_index_q > delivered_index_q);

  delivered_was_sent_a :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
      dst_valid_o |-> payload_index_q != 0 && payload_index_q <= sent_count_q);

  // without a reset of either side a send is delivered or discarded before the next
  send_resolved_a :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      src_valid_i && src_ready_o && source_clean_q && destination_resets_q == resets_at_send_q
      |-> resolved_index_q == hold_index_q);

  // a send lost to a source reset, and one discarded after a destination reset
  cp_source_reset_drops_send :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n)
      restart_clear && resolved_index_q != hold_index_q);

  cp_destination_reset_drops_send :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n) take && !seen_low_q);
`endif

endmodule
