module imb_formal_decision_order
  import imb_pkg::*;
(
    input logic            clk_i,
    input bank_cfg_array_t store_cfg_i,
    input core_token_t     core_decision_token_i,
    input logic            core_decision_token_valid_i,
    input close_event_t    ingest_decision_close_i,
    input logic            m_axis_tready_i,
    input logic            watch_choose_i
);

  localparam int unsigned PENDING_W = 4;
  localparam int unsigned STALL_W = 3;
  localparam int unsigned STALL_MAX = 2;

  logic                           decision_core_token_ready;
  logic         [    WINDOWS-1:0] decision_core_expired;
  bank_event_t                    decision_store_release;
  logic                           m_axis_tvalid;
  logic         [AXIS_DATA_W-1:0] m_axis_tdata;
  logic                           m_axis_tlast;
  stats_event_t                   decision_stats_event;

  // reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset is driven rather than assumed, so that every flop with a reset
  // starts from its reset value and the sweep before a proof can fold it.
  logic rst_ni;

  assign rst_ni = started_q;

  imb_decision u_decision (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .store_cfg_i                (store_cfg_i),
      .core_decision_token_i      (core_decision_token_i),
      .core_decision_token_valid_i(core_decision_token_valid_i),
      .decision_core_token_ready_o(decision_core_token_ready),
      .ingest_decision_close_i    (ingest_decision_close_i),
      .decision_core_expired_o    (decision_core_expired),
      .decision_store_release_o   (decision_store_release),
      .m_axis_tvalid_o            (m_axis_tvalid),
      .m_axis_tready_i            (m_axis_tready_i),
      .m_axis_tdata_o             (m_axis_tdata),
      .m_axis_tlast_o             (m_axis_tlast),
      .decision_stats_event_o     (decision_stats_event)
  );

  // token handshake held until taken
  logic        token_wait_q;
  core_token_t token_last_q;
  logic        token_take;

  assign token_take = core_decision_token_valid_i && decision_core_token_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_wait_q <= 1'b0;
      token_last_q <= '0;
    end else begin
      token_wait_q <= core_decision_token_valid_i && !decision_core_token_ready;
      token_last_q <= core_decision_token_i;
    end
  end

  always_comb begin
    if (token_wait_q) begin
      assume (core_decision_token_valid_i);
      assume (core_decision_token_i == token_last_q);
    end
  end

  // jobs between the token port and m_axis
  decision_beat_t                 beat;
  logic                           beat_out;
  logic           [PENDING_W-1:0] pending_q;
  logic           [PENDING_W-1:0] pending_next;

  assign beat = decision_beat_t'(m_axis_tdata);
  assign beat_out = m_axis_tvalid && m_axis_tready_i;
  assign pending_next = pending_q + PENDING_W'(token_take) - PENDING_W'(beat_out);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  // one watched token, chosen freely
  logic                        watch_armed_q;
  logic                        watch_done_q;
  logic        [PENDING_W-1:0] watch_ahead_q;
  logic        [    TAG_W-1:0] watch_tag_q;
  job_status_e                 watch_status_q;
  logic                        watch_start;
  logic                        watch_live;
  logic        [PENDING_W-1:0] watch_ahead;
  logic        [    TAG_W-1:0] watch_tag;
  job_status_e                 watch_status;
  logic                        watch_hit;

  assign watch_start = token_take && watch_choose_i && !watch_armed_q && !watch_done_q;
  assign watch_live = watch_armed_q || watch_start;
  assign watch_ahead = watch_armed_q ? watch_ahead_q : pending_q;
  assign watch_tag = watch_armed_q ? watch_tag_q : core_decision_token_i.tag;
  assign watch_status = watch_armed_q ? watch_status_q : core_decision_token_i.status;
  assign watch_hit = watch_live && beat_out && (watch_ahead == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_done_q <= 1'b0;
      watch_ahead_q <= '0;
      watch_tag_q <= '0;
      watch_status_q <= STATUS_DECODED;
    end else begin
      if (watch_hit) begin
        watch_armed_q <= 1'b0;
        watch_done_q  <= 1'b1;
      end else if (watch_start) begin
        watch_armed_q <= 1'b1;
      end
      if (watch_live) begin
        watch_ahead_q <= watch_ahead - PENDING_W'(beat_out);
      end
      if (watch_start) begin
        watch_tag_q <= core_decision_token_i.tag;
        watch_status_q <= core_decision_token_i.status;
      end
    end
  end

  // cycles with a job inside and nothing presented
  logic [STALL_W-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if ((pending_q != '0) && !m_axis_tvalid) begin
      stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
    end else begin
      stall_q <= '0;
    end
  end

  // decision beat held until taken
  logic                   beat_wait_q;
  logic [AXIS_DATA_W-1:0] beat_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_wait_q <= 1'b0;
      beat_last_q <= '0;
    end else begin
      beat_wait_q <= m_axis_tvalid && !m_axis_tready_i;
      beat_last_q <= m_axis_tdata;
    end
  end

  // properties
  always_comb begin
    if (rst_ni) begin
      assert (!beat_out || (pending_q != '0) || token_take);
      assert (pending_q <= PENDING_W'(OUT_FIFO_DEPTH));
      assert (!watch_hit || (beat.tag == watch_tag));
      assert (!watch_hit || (beat.status == 2'(watch_status)));
      assert (stall_q <= STALL_W'(STALL_MAX));
      assert (decision_store_release.valid == token_take);
      assert (!token_take || (decision_store_release.bank == core_decision_token_i.bank));
      assert (!beat_wait_q || (m_axis_tvalid && (m_axis_tdata == beat_last_q)));
      assert (m_axis_tlast);
    end
  end

  // reachability
  always_comb begin
    if (rst_ni) begin
      cover (watch_hit && (pending_q == PENDING_W'(OUT_FIFO_DEPTH)) && (beat.status == 2'(STATUS_TIMEOUT)));
    end
  end

endmodule
