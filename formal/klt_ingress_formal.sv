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
    input logic                grant,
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
    BAD
  } verdict_e;

  localparam int unsigned INDEX_W = 3;

  logic rst;
  logic started = 1'b0;
  logic s_axis_tready;
  geom_cfg_t geom;
  logic inj_done;

  klt_seq_if seq ();
  klt_frame_if frame ();
  klt_pix_if #(.LANE_W(RAW_W)) out ();
  klt_fault_if fault ();

  assign rst = !started;
  always_ff @(posedge clk) started <= 1'b1;

  // Run the sequencer without restarts, and start and end test frames at any time
  assign seq.run = 1'b1;
  assign seq.grant = grant;
  assign seq.restart = 1'b0;
  assign seq.drop = 1'b0;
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
  logic head_valid;
  logic head_sof;
  logic head_eol;
  logic head_half;
  logic head_leave;
  logic early_sof;
  logic judged;
  logic bad;
  logic active_q;
  logic [INDEX_W-1:0] index_q;
  logic [INDEX_W-1:0] index;
  logic [WIDTH_W-1:0] pixels_q;
  logic [WIDTH_W-1:0] pixels_before;
  logic [HEIGHT_W-1:0] lines_q;
  logic [HEIGHT_W-1:0] lines_before;
  logic [INDEX_W-1:0] grants_q;
  logic [INDEX_W-1:0] grants_before_q;
  verdict_e verdict_q;
  verdict_e verdict_before_q;

  assign head_valid = u_ingress.head_valid;
  assign head_sof = u_ingress.head.sof;
  assign head_eol = u_ingress.head.eol;
  assign head_half = u_ingress.head.half;
  assign head_leave = u_ingress.en && head_valid;

  // A SOF leaves the head only once granted, and an early one condemns the frame at once
  assign early_sof = head_valid && head_sof && active_q;
  assign judged = head_leave && (head_sof || active_q) && !early_sof;
  assign index = head_sof ? grants_q - 1'b1 : index_q;
  assign pixels_before = head_sof ? '0 : pixels_q;
  assign lines_before = head_sof ? '0 : lines_q;
  assign bad = head_half || pixels_before >= WIDTH_W'(WIDTH) ||
      (head_eol && pixels_before + WIDTH_W'(2) != WIDTH_W'(WIDTH));

  always_ff @(posedge clk) begin
    if (rst) begin
      active_q  <= 1'b0;
      index_q   <= '0;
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
      end else if (head_eol) begin
        pixels_q <= '0;
        lines_q  <= lines_before + 1'b1;
        if (lines_before + 1'b1 == HEIGHT_W'(height_q)) begin
          active_q <= 1'b0;
          if (index == INDEX_W'(watch_q)) verdict_q <= GOOD;
        end
      end else begin
        pixels_q <= pixels_before + WIDTH_W'(2);
        lines_q  <= lines_before;
      end
    end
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

  logic in_frame;

  assign in_frame = u_ingress.state == IN_FRAME;

  always_ff @(posedge clk) begin
    if (!rst) begin
      assert (active_q == in_frame);
      assert (!u_ingress.granted || (u_ingress.state == '0 && head_valid && head_sof));
      assert (!active_q || (pixels_q == u_ingress.pixels && lines_q == u_ingress.lines));
      assert (!active_q || lines_q < HEIGHT_W'(height_q));
      assert (!active_q || index_q == grants_q - 1'b1);
      assert (!(active_q || u_ingress.granted) || grants_q != '0);
      assert (verdict_q == PENDING || grants_q > INDEX_W'(watch_q) + 1'b1 ||
              (grants_q == INDEX_W'(watch_q) + 1'b1 && !active_q && !u_ingress.granted));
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

endmodule
