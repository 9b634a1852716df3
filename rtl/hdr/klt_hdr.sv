// Staggered HDR merge

module klt_hdr
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  hdr_cfg_t         cfg,
           klt_frame_if.unit frame,
           klt_exp_if.snk    in,
           klt_pix_if.src    out,
           klt_lines_if.src  lines,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned INDEX_W = 21;
  localparam int unsigned SLOTS = 1 << EXP_W;
  localparam int unsigned IN_W = 2 + EXP_W + STORE_DATA_W;
  localparam int unsigned STORE_LATENCY = 2;
  localparam int unsigned MERGE_LATENCY = 12;
  localparam int unsigned LATENCY = STORE_LATENCY + MERGE_LATENCY;

  typedef logic [1:0][RAW_W-1:0] raw_pair_t;

  // Input skid
  logic skid_reset;
  logic skid_valid;
  logic skid_ready;
  logic skid_sof;
  logic skid_eol;
  logic [EXP_W-1:0] skid_exposure;
  raw_pair_t skid_data;

  // Beat position
  logic en;
  logic [1:0] count;
  logic [EXP_W-1:0] last_exposure;
  logic take;
  logic frame_start;
  logic in_frame;
  logic live;
  logic beat_last;
  logic beat_longer;
  logic beat_final;
  logic [PAIR_W-1:0] column;
  logic [SLOTS-1:0][HEIGHT_W-1:0] rows;
  logic [SLOTS-1:0][INDEX_W-1:0] bases;
  logic [PAIR_W-1:0] beat_column;
  logic [HEIGHT_W-1:0] beat_row;
  logic [INDEX_W-1:0] beat_base;
  logic [INDEX_W-1:0] beat_index;
  logic [PAIR_W-1:0] row_pairs;

  // Store
  logic store_write;
  logic store_read;
  logic [1:0][1:0][STORE_DATA_W-1:0] store_words;
  logic [CORR_W-1:0] store_corrected;
  logic store_error;

  // Pipeline flags and the beat up to the merge
  logic [LATENCY-1:0] pipe_valid;
  logic [LATENCY-1:0] pipe_sof;
  logic [LATENCY-1:0] pipe_eol;
  logic [STORE_LATENCY-1:0] pipe_odd;
  raw_pair_t [STORE_LATENCY-1:0] pipe_data;
  logic out_valid;

  // Input line counters
  logic in_take;
  logic in_start;
  logic unused_bits;

  // Take input through the skid buffer
  assign skid_reset = rst || frame.flush;

  klt_skid #(
      .WIDTH(IN_W)
  ) u_skid (
      .clk      (clk),
      .rst      (skid_reset),
      .in_valid (in.valid),
      .in_ready (in.ready),
      .in_data  ({in.sof, in.eol, in.exposure, in.data}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data ({skid_sof, skid_eol, skid_exposure, skid_data})
  );

  // The phase comes from the position only
  assign unused_bits = ^geom.bayer;

  // One enable for every stage
  assign en = !out_valid || out.ready;
  assign skid_ready = en;
  assign take = en && skid_valid && !frame.flush;

  // Classify the beat
  assign count = (cfg.exposures == 2'd0) ? 2'd1 : cfg.exposures;
  assign last_exposure = EXP_W'(count - 2'd1);
  assign beat_last = (skid_exposure == last_exposure);
  assign beat_longer = (skid_exposure < last_exposure);
  assign frame_start = skid_sof && (skid_exposure == '0);
  assign live = take && (in_frame || frame_start) && (beat_last || beat_longer);

  // Place the beat in its exposure
  assign row_pairs = PAIR_W'(geom.width[WIDTH_W-1:1]);
  assign beat_column = skid_sof ? '0 : column;
  assign beat_row = skid_sof ? '0 : rows[skid_exposure];
  assign beat_base = skid_sof ? '0 : bases[skid_exposure];
  assign beat_index = beat_base + INDEX_W'(beat_column);
  assign beat_final = beat_last && skid_eol && (beat_row + 1'b1 == geom.height);

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      in_frame <= 1'b0;
      column   <= '0;
      rows     <= '0;
      bases    <= '0;
    end else if (live) begin
      in_frame <= !beat_final;
      column <= skid_eol ? '0 : beat_column + 1'b1;
      rows[skid_exposure] <= skid_eol ? beat_row + 1'b1 : beat_row;
      bases[skid_exposure] <= (skid_eol && beat_row[0]) ? beat_base + INDEX_W'(row_pairs) : beat_base;
    end
  end

  // Store longer exposures, read the quads for the last one
  assign store_write = live && beat_longer;
  assign store_read  = live && beat_last && (count != 2'd1);

  klt_hdr_store #(
      .INDEX_W(INDEX_W)
  ) u_store (
      .clk          (clk),
      .rst          (rst),
      .flush        (frame.flush),
      .start        (live && frame_start),
      .en           (en),
      .exposures    (count),
      .write        (store_write),
      .read         (store_read),
      .exposure     (skid_exposure[0]),
      .row_odd      (beat_row[0]),
      .index        (beat_index),
      .wdata        (skid_data),
      .inj          (inj),
      .inj_done     (inj_done),
      .words        (store_words),
      .corrected    (store_corrected),
      .uncorrectable(store_error)
  );

  // Carry the flags along the pipeline
  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      pipe_valid <= '0;
    end else if (en) begin
      pipe_valid <= {pipe_valid[LATENCY-2:0], live && beat_last};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      pipe_sof  <= {pipe_sof[LATENCY-2:0], skid_sof};
      pipe_eol  <= {pipe_eol[LATENCY-2:0], skid_eol};
      pipe_odd  <= {pipe_odd[STORE_LATENCY-2:0], beat_row[0]};
      pipe_data <= {pipe_data[STORE_LATENCY-2:0], skid_data};
    end
  end

  // Merge the exposures
  klt_hdr_merge u_merge (
      .clk    (clk),
      .en     (en),
      .cfg    (cfg),
      .words  (store_words),
      .beat   (pipe_data[STORE_LATENCY-1]),
      .row_odd(pipe_odd[STORE_LATENCY-1]),
      .merged (out.data)
  );

  assign out_valid = pipe_valid[LATENCY-1];
  assign out.valid = out_valid;
  assign out.sof = pipe_sof[LATENCY-1];
  assign out.eol = pipe_eol[LATENCY-1];

  assign frame.idle = !skid_valid && (pipe_valid == '0);

  // Count the lines that enter, per exposure
  assign in_take = in.valid && in.ready;
  assign in_start = in_take && in.sof && (in.exposure == '0);

  always_ff @(posedge clk) begin
    if (rst || frame.flush) begin
      lines.lines <= '0;
    end else if (in_take) begin
      for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
        if (in_start) begin
          lines.lines[exposure] <= '0;
        end
        if (in.eol && in.exposure == EXP_W'(exposure) && exposure < int'(count)) begin
          lines.lines[exposure] <= (in_start ? '0 : lines.lines[exposure]) + 1'b1;
        end
      end
    end
  end

  // Report store errors
  assign fault.corrected = store_corrected;

  always_comb begin
    fault.fault = '0;
    fault.fault[FLT_ECC_DATA] = store_error;
  end

endmodule
