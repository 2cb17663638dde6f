module bfs_crossing_formal (
    input logic       src_clk,
    input logic       src_rst_n,
    input logic       src_valid_i,
    input logic [1:0] src_data_i,
    input logic       watch_i,
    input logic       dst_clk,
    input logic       dst_rst_n,
    input logic       dst_accept_i
);

  // tag of a send: before the watched one, the watched one, after it
  localparam logic [1:0] TAG_BEFORE = 2'd0;
  localparam logic [1:0] TAG_WATCHED = 2'd1;
  localparam logic [1:0] TAG_AFTER = 2'd2;

  typedef struct packed {
    logic [1:0] data;
    logic [1:0] tag;
  } payload_t;

  (* gclk *) logic formal_clock;

  logic     src_ready;
  payload_t src_payload;
  logic     dst_valid;
  payload_t dst_payload;
  logic     dst_dropped;

  bfs_cdc_handshake #(
      .payload_t(payload_t)
  ) u_dut (
      .src_clk      (src_clk),
      .src_rst_n    (src_rst_n),
      .src_valid_i  (src_valid_i),
      .src_ready_o  (src_ready),
      .src_payload_i(src_payload),
      .dst_clk      (dst_clk),
      .dst_rst_n    (dst_rst_n),
      .dst_accept_i (dst_accept_i),
      .dst_valid_o  (dst_valid),
      .dst_payload_o(dst_payload),
      .dst_dropped_o(dst_dropped)
  );

  // both sides start in reset
  logic started = 1'b0;

  always_ff @(posedge formal_clock) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!src_rst_n && !dst_rst_n);
  end

  // source side record
  logic       send;
  logic       watched_sent_q = 1'b0;
  logic       later_sent_q = 1'b0;
  logic [1:0] watched_data_q = '0;

  assign send = src_valid_i && src_ready;
  assign src_payload.data = src_data_i;
  assign src_payload.tag = watched_sent_q ? TAG_AFTER : (watch_i ? TAG_WATCHED : TAG_BEFORE);

  always_ff @(posedge src_clk) begin
    if (send && watched_sent_q) later_sent_q <= 1'b1;
    if (send && !watched_sent_q && watch_i) begin
      watched_sent_q <= 1'b1;
      watched_data_q <= src_data_i;
    end
  end

`ifdef NO_RESET_AFTER_WATCH
  always_comb begin
    if (watched_sent_q) assume (src_rst_n && dst_rst_n);
  end
`endif

  // destination side record
  logic [1:0] highest_tag_q = TAG_BEFORE;
  logic       watched_delivered_q = 1'b0;
  logic       watched_dropped_q = 1'b0;

  always_ff @(posedge dst_clk) begin
    if (dst_valid) begin
      if (dst_payload.tag > highest_tag_q) highest_tag_q <= dst_payload.tag;
      if (dst_payload.tag == TAG_WATCHED) watched_delivered_q <= 1'b1;
    end
    if (dst_dropped && watched_sent_q && !later_sent_q) watched_dropped_q <= 1'b1;
  end

  // delivered at most once, in order, never invented
  always_ff @(posedge dst_clk) begin
    if (dst_valid) begin
      assert (dst_payload.tag != 2'd3);
      assert (dst_payload.tag >= highest_tag_q);
      if (dst_payload.tag == TAG_WATCHED) begin
        assert (watched_sent_q);
        assert (!watched_delivered_q);
        assert (dst_payload.data == watched_data_q);
      end
      if (dst_payload.tag == TAG_AFTER) assert (later_sent_q);
    end
  end

`ifdef NO_RESET_AFTER_WATCH
  // without a reset the watched send is delivered or discarded before the next is taken
  always_ff @(posedge src_clk) begin
    if (send && watched_sent_q && !later_sent_q) begin
      assert (watched_delivered_q || watched_dropped_q);
    end
  end
`endif

`ifdef REACH
  // the checks above are not vacuous: the watched send is delivered, also
  // after a reset of each side, and a later send follows it
  logic src_reset_seen_q = 1'b0;
  logic dst_reset_seen_q = 1'b0;

  always_ff @(posedge formal_clock) begin
    src_reset_seen_q <= src_reset_seen_q || (started && !src_rst_n);
    dst_reset_seen_q <= dst_reset_seen_q || (started && !dst_rst_n);
  end

  always_ff @(posedge dst_clk) begin
    cover (dst_valid && dst_payload.tag == TAG_WATCHED);
    cover (dst_valid && dst_payload.tag == TAG_AFTER && watched_delivered_q);
    cover (dst_valid && dst_payload.tag == TAG_WATCHED && src_reset_seen_q);
    cover (dst_valid && dst_payload.tag == TAG_WATCHED && dst_reset_seen_q);
    cover (dst_dropped && watched_sent_q && !later_sent_q);
  end
`endif

  // one pulse per delivery or discard
  always_ff @(posedge dst_clk) begin
    assert (!(dst_valid && dst_dropped));
  end

endmodule
