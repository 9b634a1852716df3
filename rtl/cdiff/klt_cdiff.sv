// Colour-difference reconstruction

module klt_cdiff
  import klt_pkg::*;
(
    input  logic             clk,
    input  logic             rst,
    input  geom_cfg_t        geom,
    input  cdiff_cfg_t       cfg,
           klt_frame_if.unit frame,
           klt_pix_if.snk    in,
           klt_pix_if.src    out,
           klt_fault_if.src  fault,
    input  inj_req_t         inj,
    output logic             inj_done
);

  localparam int unsigned IN_W = 2 * CD_P1_PIX_W;
  localparam int unsigned OUT_W = 6 * PIX_W;
  localparam int unsigned P1_WORD_W = 2 * CD_P1_PIX_W;
  localparam int unsigned P2_WORD_W = 2 * CD_P2_PIX_W;
  localparam int unsigned P1_CODE_W = P1_WORD_W + RAM_CHECK_W;
  localparam int unsigned P2_CODE_W = P2_WORD_W + RAM_CHECK_W;
  localparam int unsigned GEN1_ROWS = CD_P1_ROWS / 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LIVE,
    ST_GEN,
    ST_TAIL,
    ST_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    ROW_LIVE,
    ROW_GEN1,
    ROW_GEN2
  } row_e;

  logic clear_all;
  logic en;

  assign clear_all = rst || frame.flush;

  // Buffer the input
  logic in_ready;
  logic skid_valid;
  logic skid_ready;
  logic [IN_W+1:0] skid_data;
  logic skid_sof;
  logic [IN_W-1:0] skid_pair;

  klt_skid #(
      .WIDTH(IN_W + 2)
  ) u_in_skid (
      .clk      (clk),
      .rst      (clear_all),
      .in_valid (in.valid),
      .in_ready (in_ready),
      .in_data  ({in.sof, in.eol, in.data}),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_data)
  );

  // Hold both ports quiet from the first cycle of reset
  assign in.ready  = in_ready && !rst;
  assign skid_sof  = skid_data[IN_W+1];
  assign skid_pair = skid_data[IN_W-1:0];

  // Issue live and generated rows
  state_e state;
  row_e row_kind;
  logic [PAIR_W-1:0] column;
  logic [HEIGHT_W-1:0] row;
  logic [1:0] gen_rows;
  logic tail_second;
  logic [PAIR_W-1:0] last_column;
  logic take;
  logic start;
  logic slot_word;
  logic slot_gen1;
  logic slot_gen2;
  logic slot_tail;
  logic slot_first;
  logic slot_last;
  logic frame_done;

  assign last_column = PAIR_W'(geom.width[WIDTH_W-1:1] - 1'b1);
  assign skid_ready = en && (state == ST_IDLE || state == ST_LIVE);
  assign take = skid_ready && skid_valid;
  assign start = take && state == ST_IDLE && skid_sof;
  assign slot_gen1 = en && state == ST_GEN && row_kind == ROW_GEN1;
  assign slot_gen2 = en && state == ST_GEN && row_kind == ROW_GEN2;
  assign slot_word = start || (take && state == ST_LIVE) || slot_gen1;
  assign slot_tail = en && state == ST_TAIL;
  assign slot_first = start || column == '0;
  assign slot_last = !start && column == last_column;

  always_ff @(posedge clk) begin
    if (clear_all) begin
      state       <= ST_IDLE;
      row_kind    <= ROW_LIVE;
      column      <= '0;
      row         <= '0;
      gen_rows    <= '0;
      tail_second <= 1'b0;
    end else if (en) begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state    <= ST_LIVE;
            row_kind <= ROW_LIVE;
            column   <= PAIR_W'(1);
            row      <= '0;
            gen_rows <= '0;
          end
        end

        ST_LIVE, ST_GEN: begin
          if (slot_word || slot_gen2) begin
            if (slot_last) begin
              column      <= '0;
              state       <= ST_TAIL;
              tail_second <= 1'b0;
            end else begin
              column <= column + 1'b1;
            end
          end
        end

        ST_TAIL: begin
          tail_second <= 1'b1;
          if (tail_second) begin
            case (row_kind)
              ROW_LIVE: begin
                row <= row + 1'b1;
                if (row == geom.height - 1'b1) begin
                  row_kind <= ROW_GEN1;
                  state    <= ST_GEN;
                end else begin
                  state <= ST_LIVE;
                end
              end
              ROW_GEN1: begin
                gen_rows <= gen_rows + 1'b1;
                state    <= ST_GEN;
                if (gen_rows == 2'(GEN1_ROWS - 1)) row_kind <= ROW_GEN2;
              end
              default: state <= ST_DRAIN;
            endcase
          end
        end

        ST_DRAIN: begin
          if (frame_done) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end else if (state == ST_DRAIN && frame_done) begin
      state <= ST_IDLE;
    end
  end

  // Store pass-1 rows
  logic lb1_valid;
  logic lb1_first;
  logic lb1_last;
  logic [CD_P1_ROWS-1:0][P1_WORD_W-1:0] lb1_data;
  logic lb1_corrected;
  logic lb1_uncorrectable;
  logic lb1_write;
  logic [P1_CODE_W-1:0] lb1_inject;
  logic lb1_inj_done;

  // Flip an armed fault into the next live word
  assign lb1_write = slot_word && !slot_gen1;

  klt_inj_mask #(
      .CODE_W(P1_CODE_W),
      .TARGET(INJ_CDIFF1_ROW)
  ) u_inj1 (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(lb1_write),
      .mask (lb1_inject),
      .done (lb1_inj_done)
  );

  klt_linebuf #(
      .K    (CD_P1_ROWS - 1),
      .WIDTH(P1_WORD_W),
      .DEPTH(MAX_PAIRS)
  ) u_linebuf1 (
      .clk          (clk),
      .rst          (clear_all),
      .clear        (start),
      .en           (en),
      .in_valid     (slot_word),
      .in_first     (slot_first),
      .in_last      (slot_last),
      .in_gen       (slot_gen1),
      .in_data      (skid_pair),
      .inject       (lb1_inject),
      .out_valid    (lb1_valid),
      .out_first    (lb1_first),
      .out_last     (lb1_last),
      .out_data     (lb1_data),
      .corrected    (lb1_corrected),
      .uncorrectable(lb1_uncorrectable)
  );

  // Carry tail and pass-2 generated slots beside the line buffer
  logic [1:0] side_tail;
  logic [1:0] side_gen2;
  logic [1:0] side_first;

  always_ff @(posedge clk) begin
    if (clear_all) begin
      side_tail <= '0;
      side_gen2 <= '0;
    end else if (en) begin
      side_tail <= {side_tail[0], slot_tail};
      side_gen2 <= {side_gen2[0], slot_gen2};
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      side_first <= {side_first[0], slot_first};
    end
  end

  // Estimate the diagonal class
  logic w1_valid;
  logic w1_gen;
  logic w1_first;
  logic w1_last;
  logic w1_lane;
  logic w1_red;
  logic [CD_P1_ROWS-1:0][CD_P1_ROWS-1:0][CD_P1_PIX_W-1:0] w1_window;
  logic unused_lb1_last;

  assign unused_lb1_last = lb1_last;

  klt_cdiff_window1 u_window1 (
      .clk        (clk),
      .rst        (clear_all),
      .clear      (start),
      .en         (en),
      .last_column(last_column),
      .bayer      (geom.bayer),
      .word_valid (lb1_valid),
      .word_first (lb1_first),
      .word_data  (lb1_data),
      .tail       (side_tail[1]),
      .gen        (side_gen2[1]),
      .gen_first  (side_first[1]),
      .out_valid  (w1_valid),
      .out_gen    (w1_gen),
      .out_first  (w1_first),
      .out_last   (w1_last),
      .out_lane   (w1_lane),
      .out_red    (w1_red),
      .out_window (w1_window)
  );

  logic p1_valid;
  logic p1_gen;
  logic p1_first;
  logic p1_last;
  logic [P2_WORD_W-1:0] p1_data;

  klt_cdiff_pass1 u_pass1 (
      .clk      (clk),
      .rst      (clear_all),
      .en       (en),
      .cfg      (cfg),
      .in_valid (w1_valid),
      .in_gen   (w1_gen),
      .in_first (w1_first),
      .in_last  (w1_last),
      .in_lane  (w1_lane),
      .in_red   (w1_red),
      .in_window(w1_window),
      .out_valid(p1_valid),
      .out_gen  (p1_gen),
      .out_first(p1_first),
      .out_last (p1_last),
      .out_data (p1_data)
  );

  // Store pass-1 results
  logic lb2_valid;
  logic lb2_first;
  logic lb2_last;
  logic [CD_P2_ROWS-1:0][P2_WORD_W-1:0] lb2_data;
  logic lb2_corrected;
  logic lb2_uncorrectable;
  logic lb2_write;
  logic [P2_CODE_W-1:0] lb2_inject;
  logic lb2_inj_done;

  // Flip an armed fault into the next pass-1 result row word
  assign lb2_write = en && p1_valid && !p1_gen;

  klt_inj_mask #(
      .CODE_W(P2_CODE_W),
      .TARGET(INJ_CDIFF2_ROW)
  ) u_inj2 (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(lb2_write),
      .mask (lb2_inject),
      .done (lb2_inj_done)
  );

  klt_linebuf #(
      .K    (CD_P2_ROWS - 1),
      .WIDTH(P2_WORD_W),
      .DEPTH(MAX_PAIRS)
  ) u_linebuf2 (
      .clk          (clk),
      .rst          (clear_all),
      .clear        (start),
      .en           (en),
      .in_valid     (p1_valid),
      .in_first     (p1_first),
      .in_last      (p1_last),
      .in_gen       (p1_gen),
      .in_data      (p1_data),
      .inject       (lb2_inject),
      .out_valid    (lb2_valid),
      .out_first    (lb2_first),
      .out_last     (lb2_last),
      .out_data     (lb2_data),
      .corrected    (lb2_corrected),
      .uncorrectable(lb2_uncorrectable)
  );

  // Estimate the axial classes
  logic w2_valid;
  logic w2_sof;
  logic w2_eol;
  logic w2_lane;
  logic [CD_P2_ROWS-1:0][CD_P2_ROWS-1:0][CD_P2_PIX_W-1:0] w2_window;
  logic w2_tail_blocked;

  klt_cdiff_window2 u_window2 (
      .clk         (clk),
      .rst         (clear_all),
      .clear       (start),
      .en          (en),
      .bayer       (geom.bayer),
      .word_valid  (lb2_valid),
      .word_first  (lb2_first),
      .word_last   (lb2_last),
      .word_data   (lb2_data),
      .out_valid   (w2_valid),
      .out_sof     (w2_sof),
      .out_eol     (w2_eol),
      .out_lane    (w2_lane),
      .out_window  (w2_window),
      .tail_blocked(w2_tail_blocked)
  );

  logic p2_valid;
  logic p2_sof;
  logic p2_eol;
  logic [1:0][3*PIX_W-1:0] p2_data;

  klt_cdiff_pass2 u_pass2 (
      .clk      (clk),
      .rst      (clear_all),
      .en       (en),
      .cfg      (cfg),
      .in_valid (w2_valid),
      .in_sof   (w2_sof),
      .in_eol   (w2_eol),
      .in_lane  (w2_lane),
      .in_window(w2_window),
      .out_valid(p2_valid),
      .out_sof  (p2_sof),
      .out_eol  (p2_eol),
      .out_data (p2_data)
  );

  // Buffer the output, whose registered ready enables every stage
  logic out_skid_valid;
  logic [OUT_W+1:0] out_skid_data;

  klt_skid #(
      .WIDTH(OUT_W + 2)
  ) u_out_skid (
      .clk      (clk),
      .rst      (clear_all),
      .in_valid (p2_valid),
      .in_ready (en),
      .in_data  ({p2_sof, p2_eol, p2_data}),
      .out_valid(out_skid_valid),
      .out_ready(out.ready),
      .out_data (out_skid_data)
  );

  assign out.valid = out_skid_valid && !rst;
  assign out.sof   = out_skid_data[OUT_W+1];
  assign out.eol   = out_skid_data[OUT_W];
  assign out.data  = out_skid_data[OUT_W-1:0];

  // Count output rows to the end of the frame
  logic [HEIGHT_W-1:0] out_row;

  assign frame_done = out.valid && out.ready && out.eol && out_row == geom.height - 1'b1;

  always_ff @(posedge clk) begin
    if (clear_all || start) begin
      out_row <= '0;
    end else if (out.valid && out.ready && out.eol) begin
      out_row <= out_row + 1'b1;
    end
  end

  assign frame.idle = state == ST_IDLE;

  // Report errors
  always_ff @(posedge clk) begin
    if (rst) begin
      fault.corrected <= '0;
      fault.fault     <= '0;
    end else begin
      fault.corrected           <= CORR_W'(lb1_corrected) + CORR_W'(lb2_corrected);
      fault.fault               <= '0;
      fault.fault[FLT_ECC_DATA] <= lb1_uncorrectable || lb2_uncorrectable;
    end
  end

  // Report injections
  assign inj_done = lb1_inj_done || lb2_inj_done;

endmodule
