// Malformed frame proof harness

module klt_ingress_formal
  import klt_pkg::*;
#(
    parameter int unsigned WIDTH = 64
) (
    input logic                clk,
    input logic                s_axis_tvalid,
    input logic         [31:0] s_axis_tdata,
    input logic         [ 3:0] s_axis_tkeep,
    input logic         [ 0:0] s_axis_tuser,
    input logic                s_axis_tlast,
    input logic         [ 1:0] s_axis_tdest,
    input logic                grant,
    input logic                drop,
    input logic                out_ready,
    input logic         [ 2:0] height_pick,
    input logic         [ 1:0] watch_pick,
    input bayer_e              bayer,
    input logic                test_start,
    input logic                test_end,
    input ingress_cfg_t        cfg,
    input inj_req_t            inj
);

  typedef enum logic [1:0] {
    PENDING,
    GOOD,
    BAD,
    DROPPED
  } verdict_e;

  localparam int unsigned INDEX_W = 3;

  logic rst;
  logic started = 1'b0;
  logic s_axis_tready;
  geom_cfg_t geom;
  logic inj_done;

  klt_seq_if seq ();
  klt_frame_if frame ();
  klt_exp_if out ();
  klt_fault_if fault ();

  assign rst = !started;
  always_ff @(posedge clk) started <= 1'b1;

  // Run the sequencer without restarts, and drop frames and start and end
  // test frames at any time
  assign seq.run = 1'b1;
  assign seq.grant = grant;
  assign seq.restart = 1'b0;
  assign seq.drop = drop;
  assign seq.count_load = 1'b0;
  assign seq.count_value = '0;
  assign seq.test_start = test_start;
  assign seq.test_end = test_end;
  assign frame.flush = 1'b0;
  assign out.ready = out_ready;

  klt_ingress u_ingress (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .cfg          (cfg),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .seq          (seq),
      .frame        (frame),
      .out          (out),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  // Hold the height and the watched frame from the first cycle
  logic [2:0] height_q;
  logic [1:0] watch_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      height_q <= height_pick;
      watch_q  <= watch_pick;
    end
  end

  always_comb begin
    assume (height_pick >= 3'd2 && height_pick <= 3'd4);
    if (!rst) assume (height_pick == height_q && watch_pick == watch_q);
  end

  assign geom.width  = WIDTH_W'(WIDTH);
  assign geom.height = HEIGHT_W'(height_pick);
  assign geom.bayer  = bayer;

  // Judge every granted frame from the beats at the buffer head
  localparam int unsigned WORDS_W = 8;
  localparam int unsigned ROOM_W = 16;

  logic head_valid;
  logic head_sof;
  logic head_eol;
  logic head_half;
  logic [EXP_W-1:0] head_exposure;
  logic head_start;
  logic head_leave;
  logic early_sof;
  logic judged;
  logic bad;
  logic granted_q;
  logic cancelled_q;
  logic drop_taken;
  logic quiet_q;
  logic active_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index;
  logic [EXP_W-1:0] last;
  logic [EXP_W-1:0] last_q;
  logic [EXP_W-1:0] line_exposure_q;
  logic [WIDTH_W-1:0] pixels_q;
  logic [WIDTH_W-1:0] pixels_before;
  logic [MAX_EXPOSURES-1:0] started_q;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines_q;
  logic [HEIGHT_W-1:0] lines_before;
  logic [MAX_EXPOSURES-2:0][1:0][WORDS_W-1:0] words_q;
  logic [WORDS_W-1:0] freed_q;
  logic [WORDS_W-1:0] word_index;
  logic [ROOM_W-1:0] pool;
  logic [ROOM_W-1:0] frame_pool;
  logic line_bad;
  logic rule_bad;
  logic quad_bad;
  logic [INDEX_W-1:0] grants_q;
  logic [INDEX_W-1:0] grants_before_q;
  verdict_e verdict_q;
  verdict_e verdict_before_q;

  assign head_valid = u_ingress.head_valid;
  assign head_sof = u_ingress.head.sof;
  assign head_eol = u_ingress.head.eol;
  assign head_half = u_ingress.head.half;
  assign head_exposure = u_ingress.head.exposure;
  assign head_start = head_sof && head_exposure == '0;
  assign head_leave = u_ingress.en && head_valid;

  // A frame SOF leaves the head only once granted, and an early one condemns
  // the frame at once. An outside drop takes the frame from its grant on, and
  // a granted SOF that stays at the head in the drop cycle leaves later
  // unjudged. The stagger rules are judged from word counts, as the interface
  // specification gives them.
  assign early_sof = head_valid && head_start && active_q;
  assign drop_taken = drop && (active_q || granted_q) && !early_sof;
  assign judged = head_leave && ((head_start && !cancelled_q) || active_q) && !early_sof;

  always_ff @(posedge clk) begin
    if (rst || test_start) begin
      granted_q   <= 1'b0;
      cancelled_q <= 1'b0;
    end else begin
      if (seq.grant && seq.sof_waiting) begin
        granted_q <= 1'b1;
      end else if (head_leave && head_start) begin
        granted_q <= 1'b0;
      end
      if (head_leave && head_start) begin
        cancelled_q <= 1'b0;
      end else if (drop_taken && granted_q) begin
        cancelled_q <= 1'b1;
      end
    end
  end

  assign index = head_start ? grants_q - 1'b1 : index_q;
  assign last = head_start ? ((cfg.exposures == '0) ? '0 : cfg.exposures - 1'b1) : last_q;
  assign pool = (last == EXP_W'(1)) ? ROOM_W'(2 * STORE_WORDS) : ROOM_W'(STORE_WORDS);
  assign frame_pool = (last_q == EXP_W'(1)) ? ROOM_W'(2 * STORE_WORDS) : ROOM_W'(STORE_WORDS);
  assign pixels_before = head_start ? '0 : pixels_q;
  assign lines_before = (head_start || head_exposure > last) ? '0 : lines_q[head_exposure];
  assign word_index = (head_start || head_exposure >= last) ? '0 :
      words_q[head_exposure][lines_before[0]];
  assign line_bad = head_half || pixels_before >= WIDTH_W'(WIDTH) ||
      (head_eol && pixels_before + WIDTH_W'(2) != WIDTH_W'(WIDTH));

  always_comb begin
    quad_bad = 1'b0;
    for (int exposure = 0; exposure < MAX_EXPOSURES - 1; exposure++) begin
      if (EXP_W'(exposure) < last && 32'(lines_q[exposure]) < 2 * (32'(lines_before) / 2) + 2) begin
        quad_bad = 1'b1;
      end
    end
    if (head_exposure != last || pixels_before != '0) quad_bad = 1'b0;
  end

  always_comb begin
    rule_bad = 1'b0;
    if (head_exposure > last) rule_bad = 1'b1;
    else if (pixels_before != '0 && head_exposure != line_exposure_q) rule_bad = 1'b1;
    else if (head_sof && (started_q[head_exposure] || !started_q[head_exposure-1'b1])) begin
      rule_bad = 1'b1;
    end else if (!head_sof && (!started_q[head_exposure] || lines_before == HEIGHT_W'(height_q))) begin
      rule_bad = 1'b1;
    end else if (head_exposure < last && 32'(word_index) >= 32'(pool) + 32'(freed_q)) begin
      rule_bad = 1'b1;
    end else if (last != '0) begin
      rule_bad = quad_bad;
    end
  end

  assign bad = line_bad || (!head_start && rule_bad);

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q  <= 1'b0;
      index_q   <= '0;
      last_q    <= '0;
      pixels_q  <= '0;
      lines_q   <= '0;
      verdict_q <= PENDING;
    end else if (early_sof) begin
      active_q <= 1'b0;
      if (index_q == INDEX_W'(watch_q)) verdict_q <= BAD;
    end else if (judged) begin
      active_q <= 1'b1;
      index_q  <= index;
      if (bad) begin
        active_q <= 1'b0;
        if (index == INDEX_W'(watch_q)) verdict_q <= BAD;
      end else if (drop_taken) begin
        active_q <= 1'b0;
        if (index == INDEX_W'(watch_q)) verdict_q <= DROPPED;
      end else begin
        line_exposure_q <= head_exposure;
        if (head_start) begin
          last_q    <= last;
          started_q <= MAX_EXPOSURES'(1);
          lines_q   <= '0;
          words_q   <= '0;
          freed_q   <= '0;
        end else if (head_sof) begin
          started_q[head_exposure] <= 1'b1;
        end
        if (head_exposure < last) begin
          words_q[head_exposure][lines_before[0]] <= word_index + 1'b1;
        end else if (last != '0 && lines_before[0]) begin
          freed_q <= (head_start ? '0 : freed_q) + 1'b1;
        end
        if (head_eol) begin
          pixels_q <= '0;
          lines_q[head_exposure] <= lines_before + 1'b1;
          if (head_exposure == last && lines_before + 1'b1 == HEIGHT_W'(height_q)) begin
            active_q <= 1'b0;
            if (index == INDEX_W'(watch_q)) verdict_q <= GOOD;
          end
        end else begin
          pixels_q <= pixels_before + WIDTH_W'(2);
        end
      end
    end else if (drop_taken) begin
      active_q <= 1'b0;
      if ((active_q ? index_q : grants_q - 1'b1) == INDEX_W'(watch_q)) verdict_q <= DROPPED;
    end
  end

  // No beat of a dropped frame reaches the output until the next frame SOF
  // passes
  always_ff @(posedge clk) begin
    if (rst) begin
      quiet_q <= 1'b0;
    end else if (drop_taken) begin
      quiet_q <= 1'b1;
    end else if (judged && head_start && !bad) begin
      quiet_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (!(quiet_q && out.valid));
      assert (!(quiet_q && active_q));
    end
  end

  // Change the exposure count only between frames
  logic [EXP_W-1:0] exposures_q;

  always_ff @(posedge clk) exposures_q <= cfg.exposures;

  always_comb begin
    if (!rst && active_q) assume (cfg.exposures == exposures_q);
  end

  // Number the granted frames
  always_ff @(posedge clk) begin
    if (rst) begin
      grants_q <= '0;
      grants_before_q <= '0;
      verdict_before_q <= PENDING;
    end else begin
      if (seq.grant && seq.sof_waiting && grants_q != '1) grants_q <= grants_q + 1'b1;
      grants_before_q  <= grants_q;
      verdict_before_q <= verdict_q;
    end
  end

  // Report events one cycle after their beat, so they belong to the frame granted before that
  logic watched_event;
  logic judged_bad;
  logic judged_good;

  assign watched_event = grants_before_q == INDEX_W'(watch_q) + 1'b1;
  assign judged_bad = verdict_q == BAD && verdict_before_q != BAD;
  assign judged_good = verdict_q == GOOD && verdict_before_q != GOOD;

  // Tie the judge to the checker so that the induction closes
  localparam logic [1:0] IN_FRAME = 2'd1;
  localparam logic [1:0] DROPPING = 2'd2;

  logic in_frame;

  assign in_frame = u_ingress.state == IN_FRAME;

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (active_q == in_frame);
      assert (u_ingress.state <= DROPPING);
      assert (u_ingress.granted == granted_q);
      assert (!granted_q || (!in_frame && head_valid && head_start && !active_q));
      assert (cancelled_q == (granted_q && u_ingress.state == DROPPING));
      assert (!active_q || (last_q == u_ingress.last_q && last_q < EXP_W'(MAX_EXPOSURES)));
      assert (!active_q || (pixels_q == u_ingress.pixels && line_exposure_q == u_ingress.line_exposure));
      assert (!active_q || (pixels_q == '0 || line_exposure_q <= last_q));
      assert (!active_q || (lines_q == u_ingress.lines && started_q[0]));
      for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
        if (active_q && EXP_W'(exposure) <= last_q) begin
          assert (started_q[exposure] == u_ingress.started[exposure]);
          assert (lines_q[exposure] <= HEIGHT_W'(height_q));
          assert (lines_q[exposure] == '0 || started_q[exposure]);
        end
        if (active_q && EXP_W'(exposure) > last_q) begin
          assert (!started_q[exposure] && lines_q[exposure] == '0);
        end
      end
      for (int exposure = 1; exposure < MAX_EXPOSURES; exposure++) begin
        if (active_q && started_q[exposure]) assert (started_q[exposure-1]);
      end
      for (int exposure = 0; exposure < MAX_EXPOSURES - 1; exposure++) begin
        for (int parity = 0; parity < 2; parity++) begin
          if (active_q && EXP_W'(exposure) < last_q) begin
            assert (u_ingress.room[exposure][parity] ==
                    ROOM_W'(32'(frame_pool) - 32'(words_q[exposure][parity]) + 32'(freed_q)));
            assert (32'(words_q[exposure][parity]) ==
                    (32'(lines_q[exposure]) + 1 - parity) / 2 * (WIDTH / 2) +
                    ((pixels_q != '0 && line_exposure_q == EXP_W'(exposure) &&
                      lines_q[exposure][0] == parity[0]) ? 32'(pixels_q) / 2 : 0));
          end
        end
      end
      assert (!active_q || last_q == '0 || 32'(freed_q) ==
              32'(lines_q[last_q]) / 2 * (WIDTH / 2) +
              ((pixels_q != '0 && line_exposure_q == last_q && lines_q[last_q][0]) ?
              32'(pixels_q) / 2 : 0));
      assert (!active_q || lines_q[last_q] < HEIGHT_W'(height_q));
      assert (!active_q || index_q == grants_q - 1'b1);
      assert (!(active_q || u_ingress.granted) || grants_q != '0);
      assert (verdict_q == PENDING || grants_q > INDEX_W'(watch_q) + 1'b1 ||
              (grants_q == INDEX_W'(watch_q) + 1'b1 && !active_q &&
               (!granted_q || (verdict_q == DROPPED && cancelled_q))));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (fault.fault[FLT_MALFORMED] == seq.frame_abort);
      assert (!(seq.frame_abort || seq.frame_end || seq.frame_start) || grants_before_q != '0);
      assert ((watched_event && seq.frame_abort) == judged_bad);
      assert ((watched_event && seq.frame_end) == judged_good);
    end
  end

  // A beat with an index of E or more is flagged and never passed, at every E
  logic index_bad_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      index_bad_q <= 1'b0;
    end else begin
      index_bad_q <= judged && !head_start && head_exposure > last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst) begin
      if (index_bad_q) assert (fault.fault[FLT_MALFORMED]);
      if (out.valid) assert (out.exposure <= last_q);
    end
  end

`ifdef REACH
  // Reach a quad, an SOF order and an index malformation of staggered frames
  always_ff @(posedge clk) begin
    if (!rst) begin
      cover (judged && !head_start && last != '0 && quad_bad && !line_bad);
      cover (judged && !head_start && last == 2'd2 && head_sof && !started_q[head_exposure-1'b1]);
      cover (index_bad_q && last_q != '0);
      cover (drop_taken && granted_q && head_leave && last != '0);
    end
  end
`endif

endmodule
