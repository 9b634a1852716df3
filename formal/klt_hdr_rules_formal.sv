// Stagger rule proof harness

module klt_hdr_rules_formal
  import klt_pkg::*;
#(
    parameter int unsigned EXPOSURES  = 2,
    parameter int unsigned COLUMN_W   = 5,
    parameter int unsigned MIN_HEIGHT = 16
) (
    input logic                         clk,
    input logic                         s_axis_tvalid,
    input logic          [        31:0] s_axis_tdata,
    input logic          [         3:0] s_axis_tkeep,
    input logic          [         0:0] s_axis_tuser,
    input logic                         s_axis_tlast,
    input logic          [         1:0] s_axis_tdest,
    input logic                         run,
    input logic                         grant,
    input logic                         restart,
    input logic                         drop,
    input logic                         test_start,
    input logic                         test_end,
    input logic                         test_pair,
    input logic                         flush,
    input logic                         out_ready,
    input logic          [HEIGHT_W-1:0] height,
    input test_pattern_e                test_pattern,
    input inj_req_t                     inj
);

  localparam int unsigned LAST = EXPOSURES - 1;
  localparam int unsigned INDEX_W = 21;
  localparam int unsigned SUM_W = INDEX_W + 1;
  localparam int unsigned POOLS = 2 * (MAX_EXPOSURES - 1);
  localparam logic [SUM_W-1:0] POOL_WORDS = SUM_W'((EXPOSURES == 2) ? 2 * STORE_WORDS : STORE_WORDS);
  localparam logic [1:0] IN_FRAME = 2'd1;

  typedef struct packed {
    logic                                   frame;
    logic [MAX_EXPOSURES-1:0]               started;
    logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines;
    logic [COLUMN_W:0]                      column;
    logic [EXP_W-1:0]                       line_exposure;
  } stream_t;

  logic rst = 1'b1;
  logic s_axis_tready;
  geom_cfg_t geom;
  ingress_cfg_t cfg;
  logic inj_done;

  klt_seq_if seq ();
  klt_frame_if frame ();
  klt_exp_if out ();
  klt_fault_if fault ();

  always_ff @(posedge clk) rst <= 1'b0;

  // Free sequencer, flushes and output stalls, fixed geometry and exposure count
  assign seq.run = run;
  assign seq.grant = grant;
  assign seq.restart = restart;
  assign seq.drop = drop;
  assign seq.count_load = 1'b0;
  assign seq.count_value = '0;
  assign seq.test_start = test_start;
  assign seq.test_end = test_end;
  assign frame.flush = flush;
  assign out.ready = out_ready;
  assign geom = '{width: WIDTH_W'(2 << COLUMN_W), height: height, bayer: BAYER_RGGB};
  assign cfg = '{test_pattern: test_pattern, exposures: 2'(EXPOSURES), test_pair: test_pair};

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

  // Hold the height
  logic [HEIGHT_W-1:0] height_q;

  always_ff @(posedge clk) height_q <= height;

  always_comb begin
    if (!rst) assume (height == height_q);
    assume (height[0] == 1'b0);
    assume (height >= HEIGHT_W'(MIN_HEIGHT) && height <= HEIGHT_W'(2160));
  end

  function automatic logic [INDEX_W-1:0] row_base(logic [HEIGHT_W-1:0] row);
    return INDEX_W'(row >> 1) << COLUMN_W;
  endfunction

  // Words a pool has taken, and words of odd rows the last exposure has passed
  function automatic logic [INDEX_W-1:0] written(stream_t stream, int unsigned pool);
    logic [HEIGHT_W-1:0] rows;
    logic [ INDEX_W-1:0] words;
    rows  = stream.lines[pool/2];
    words = row_base(rows + HEIGHT_W'(pool % 2 == 0));
    if (stream.line_exposure == EXP_W'(pool / 2) && rows[0] == 1'(pool % 2)) begin
      words += INDEX_W'(stream.column);
    end
    return words;
  endfunction

  function automatic logic [INDEX_W-1:0] passed(stream_t stream);
    logic [INDEX_W-1:0] words;
    words = row_base(stream.lines[LAST]);
    if (stream.line_exposure == EXP_W'(LAST) && stream.lines[LAST][0]) begin
      words += INDEX_W'(stream.column);
    end
    return words;
  endfunction

  // A beat of the stream against the exposure and stagger rules
  function automatic logic legal(stream_t stream, logic sof, logic eol, logic [EXP_W-1:0] exposure);
    logic [HEIGHT_W-1:0] row;
    logic [ INDEX_W-1:0] index;
    if (sof && exposure == '0) return !eol;
    if (!stream.frame || exposure > EXP_W'(LAST)) return 1'b0;
    if (stream.column >= (COLUMN_W + 1)'(1 << COLUMN_W)) return 1'b0;
    if (eol && stream.column != (COLUMN_W + 1)'((1 << COLUMN_W) - 1)) return 1'b0;
    if (stream.column != '0 && (sof || exposure != stream.line_exposure)) return 1'b0;
    row = stream.lines[exposure];
    if (sof && (stream.started[exposure] || !stream.started[exposure-1'b1])) return 1'b0;
    if (!sof && (!stream.started[exposure] || row >= height)) return 1'b0;
    index = row_base(row) + INDEX_W'(stream.column);
    if (exposure < EXP_W'(LAST)) return SUM_W'(index) < POOL_WORDS + SUM_W'(passed(stream));
    if (stream.column == '0) begin
      for (int longer = 0; longer < LAST; longer++) begin
        if (stream.lines[longer] < (row | HEIGHT_W'(1)) + 1'b1) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic stream_t advance(stream_t stream, logic sof, logic eol,
                                      logic [EXP_W-1:0] exposure);
    stream_t next;
    logic [HEIGHT_W-1:0] row;
    next = stream;
    if (sof && exposure == '0) begin
      next.frame   = 1'b1;
      next.started = MAX_EXPOSURES'(1);
      next.lines   = '0;
      next.column  = '0;
    end else if (sof) begin
      next.started[exposure] = 1'b1;
    end
    row = next.lines[exposure];
    next.line_exposure = exposure;
    next.column = eol ? '0 : next.column + 1'b1;
    if (eol) begin
      next.lines[exposure] = row + 1'b1;
      if (exposure == EXP_W'(LAST) && row + 1'b1 == height) next.frame = 1'b0;
    end
    return next;
  endfunction

  // Stream that leaves the checker, and the stream with the beat still held
  // in its output register
  stream_t stream_q;
  stream_t ahead;
  logic take;

  assign take = out.valid && out.ready && !flush;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      stream_q <= '0;
    end else if (take) begin
      stream_q <= advance(stream_q, out.sof, out.eol, out.exposure);
    end
  end

  assign ahead = out.valid ? advance(stream_q, out.sof, out.eol, out.exposure) : stream_q;

  // Every beat offered to the merge unit keeps the rules
  always_comb begin
    if (!rst && out.valid) begin
      assert (legal(stream_q, out.sof, out.eol, out.exposure));
    end
  end

  // Stream state against the checker
  always_comb begin
    if (!rst && u_ingress.state == IN_FRAME) begin
      assert (ahead.frame);
      assert (u_ingress.last_q == EXP_W'(LAST));
      assert (u_ingress.pixels == WIDTH_W'({ahead.column, 1'b0}));
      assert (u_ingress.line_exposure == ahead.line_exposure);
      assert (u_ingress.started == ahead.started);
      assert (u_ingress.lines == ahead.lines);
      for (int pool = 0; pool < POOLS; pool++) begin
        if (pool / 2 < LAST) begin
          assert (SUM_W'(u_ingress.room[pool/2][pool%2]) ==
                  POOL_WORDS + SUM_W'(passed(ahead)) - SUM_W'(written(ahead, pool)));
        end
      end
    end
  end

  // Stream bookkeeping
  logic [HEIGHT_W-1:0] last_begun;

  assign last_begun = stream_q.lines[LAST] +
      HEIGHT_W'(stream_q.column != '0 && stream_q.line_exposure == EXP_W'(LAST));

  always_comb begin
    if (!rst && stream_q.frame) begin
      assert (stream_q.started[0]);
      assert (stream_q.lines[LAST] < height);
      for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
        if (exposure > LAST) assert (!stream_q.started[exposure]);
        if (exposure > LAST || !stream_q.started[exposure]) begin
          assert (stream_q.lines[exposure] == '0);
        end else begin
          assert (stream_q.lines[exposure] <= height);
        end
        if (exposure > 0 && stream_q.started[exposure]) assert (stream_q.started[exposure-1]);
      end
      assert (stream_q.column <= (COLUMN_W + 1)'(1 << COLUMN_W));
      if (stream_q.column != '0) begin
        assert (stream_q.line_exposure <= EXP_W'(LAST));
        assert (stream_q.started[stream_q.line_exposure]);
        assert (stream_q.lines[stream_q.line_exposure] < height);
      end
      for (int pool = 0; pool < POOLS; pool++) begin
        if (pool / 2 < LAST) begin
          assert (SUM_W'(written(stream_q, pool)) <= POOL_WORDS + SUM_W'(passed(stream_q)));
        end
      end
      if (last_begun != '0) begin
        for (int exposure = 0; exposure < LAST; exposure++) begin
          assert (stream_q.lines[exposure] >= ((last_begun - 1'b1) | HEIGHT_W'(1)) + 1'b1);
        end
      end
    end
  end

  // Reach the odd row of the last exposure and the end of a frame
  logic ended_q;

  always_ff @(posedge clk) begin
    ended_q <= !rst && take && stream_q.frame &&
        !advance(stream_q, out.sof, out.eol, out.exposure).frame;
  end

  always_comb begin
    if (!rst) begin
      cover (take && out.exposure == EXP_W'(LAST) && stream_q.lines[LAST][0]);
      cover (ended_q);
    end
  end

endmodule
