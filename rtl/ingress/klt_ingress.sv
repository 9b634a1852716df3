// Input checker and elastic buffer

module klt_ingress
  import klt_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst,
    input  geom_cfg_t                geom,
    input  ingress_cfg_t             cfg,
    input  logic                     s_axis_tvalid,
    output logic                     s_axis_tready,
    input  logic              [31:0] s_axis_tdata,
    input  logic              [ 3:0] s_axis_tkeep,
    input  logic              [ 0:0] s_axis_tuser,
    input  logic                     s_axis_tlast,
           klt_seq_if.ingress        seq,
           klt_frame_if.unit         frame,
           klt_pix_if.src            out,
           klt_fault_if.src          fault,
    input  inj_req_t                 inj,
    output logic                     inj_done
);

  localparam int unsigned COUNT_W = $clog2(EB_DEPTH + 1);
  localparam int unsigned WORD_W = 2 * RAW_W + 3;
  localparam int unsigned CODE_W = WORD_W + RAM_CHECK_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(EB_DEPTH);

  typedef enum logic [1:0] {
    WAIT_SOF,
    IN_FRAME,
    DROPPING
  } check_state_e;

  typedef struct packed {
    logic                  sof;
    logic                  eol;
    logic                  half;
    logic [1:0][RAW_W-1:0] data;
  } beat_t;

  // Input register
  logic in_valid;
  beat_t in_beat;

  // Test frame
  logic testing;
  logic test_over;
  logic resume;
  logic sensor_valid;
  logic test_drop;
  logic [31:0] dropped;
  logic gen_busy;
  logic gen_valid;
  logic gen_hold;
  logic gen_sof;
  logic gen_eol;
  logic [1:0][RAW_W-1:0] gen_data;
  beat_t gen_beat;
  beat_t push_beat;

  // Gate and occupancy
  logic gate_open;
  logic overflowed;
  logic restart;
  logic empty;
  logic push_request;
  logic push;
  logic overflow;
  logic leave;
  logic [COUNT_W-1:0] held;
  logic [COUNT_W-1:0] stored;
  logic [CODE_W-1:0] inject_mask;

  // Read side
  logic en;
  logic read;
  logic buffer_full;
  logic buffer_empty;
  beat_t buffer_beat;
  logic buffer_corrected;
  logic buffer_error;
  logic report_fixed;
  logic report_broken;
  logic held_fixed;
  logic held_broken;
  logic fetch_valid;
  beat_t fetch;
  logic fetch_fixed;
  logic fetch_broken;
  logic word_valid;
  beat_t word;
  logic word_fixed;
  logic word_broken;
  logic head_valid;
  beat_t head;

  // Checker
  check_state_e state;
  logic granted;
  logic head_blocked;
  logic [WIDTH_W-1:0] pixels;
  logic [WIDTH_W-1:0] pixels_before;
  logic [WIDTH_W-1:0] pixels_next;
  logic [HEIGHT_W-1:0] lines;
  logic [HEIGHT_W-1:0] lines_before;
  logic line_long;
  logic line_bad;
  logic malformed;
  logic pass;
  logic frame_done;
  logic early_sof;
  logic out_valid;
  logic out_free;
  logic unused_inputs;

  assign unused_inputs = ^{s_axis_tdata[31:28], s_axis_tdata[15:12], buffer_full, stored};

  assign s_axis_tready = !rst;
  assign restart = seq.restart || frame.flush;
  assign empty = restart || seq.test_start;

  // Register the sensor beat
  always_ff @(posedge clk) begin
    if (rst) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= s_axis_tvalid;
    end
  end

  always_ff @(posedge clk) begin
    in_beat.sof <= s_axis_tuser[0];
    in_beat.eol <= s_axis_tlast;
    in_beat.half <= (s_axis_tkeep == 4'b0011);
    in_beat.data[0] <= s_axis_tdata[RAW_W-1:0];
    in_beat.data[1] <= (s_axis_tkeep == 4'b0011) ? '0 : s_axis_tdata[16+:RAW_W];
  end

  // Generate the test frame. Beats stop being formed at 1,023 held pairs, and
  // the beat formed one cycle earlier still fits, so a late grant only slows it.
  assign gen_hold = held >= FULL - 1'b1;

  klt_ingress_gen u_generator (
      .clk    (clk),
      .rst    (rst),
      .start  (seq.test_start),
      .stop   (restart),
      .hold   (gen_hold),
      .geom   (geom),
      .pattern(cfg.test_pattern),
      .busy   (gen_busy),
      .valid  (gen_valid),
      .sof    (gen_sof),
      .eol    (gen_eol),
      .data   (gen_data)
  );

  assign gen_beat = '{sof: gen_sof, eol: gen_eol, half: 1'b0, data: gen_data};

  // Drop sensor beats from the test start to the first SOF after the test
  // frame's end in the pipeline. Resuming earlier would leave the sensor SOF
  // waiting at the head through the drain, which overflows a wide frame.
  assign resume = testing && test_over && !gen_busy && in_beat.sof;
  assign sensor_valid = in_valid && (!testing || resume);
  assign test_drop = in_valid && testing && !resume;

  always_ff @(posedge clk) begin
    if (rst || restart) begin
      testing   <= 1'b0;
      test_over <= 1'b0;
    end else if (seq.test_start) begin
      testing   <= 1'b1;
      test_over <= 1'b0;
    end else if (in_valid && resume) begin
      testing   <= 1'b0;
      test_over <= 1'b0;
    end else if (seq.test_end && testing) begin
      test_over <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      dropped <= '0;
    end else if (test_drop && dropped != '1) begin
      dropped <= dropped + 1'b1;
    end
  end

  assign seq.test_running = testing;
  assign seq.test_dropped = dropped;

  // Open the gate at a SOF while running
  always_comb begin
    push_request = 1'b0;
    if (gen_valid) begin
      push_request = !empty;
    end else if (sensor_valid && !empty) begin
      if (gate_open) begin
        push_request = !(in_beat.sof && !seq.run);
      end else begin
        push_request = in_beat.sof && seq.run && !overflowed;
      end
    end
  end

  assign overflow = push_request && (held == FULL) && !leave;
  assign push = push_request && !overflow;

  always_ff @(posedge clk) begin
    if (rst || restart) begin
      gate_open  <= 1'b0;
      overflowed <= 1'b0;
    end else if (overflow) begin
      gate_open  <= 1'b0;
      overflowed <= 1'b1;
    end else if (seq.test_start) begin
      gate_open <= 1'b0;
    end else if (sensor_valid) begin
      if (gate_open && in_beat.sof && !seq.run) begin
        gate_open <= 1'b0;
      end else if (push) begin
        gate_open <= 1'b1;
      end
    end
  end

  // Store the beat
  assign push_beat = gen_valid ? gen_beat : in_beat;

  klt_inj_mask #(
      .CODE_W(CODE_W),
      .TARGET(INJ_ELASTIC)
  ) u_inject (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(push),
      .mask (inject_mask),
      .done (inj_done)
  );

  // The buffer never fills because held counts every stored pair and the
  // head beat, and pushes stop at EB_DEPTH held pairs.
  klt_fifo #(
      .DEPTH(EB_DEPTH),
      .WIDTH(WORD_W),
      .ECC  (1'b1)
  ) u_buffer (
      .clk          (clk),
      .rst          (rst),
      .clear        (empty),
      .push         (push),
      .wdata        (push_beat),
      .inject       (inject_mask),
      .full         (buffer_full),
      .pop          (read),
      .rdata        (buffer_beat),
      .empty        (buffer_empty),
      .count        (stored),
      .corrected    (buffer_corrected),
      .uncorrectable(buffer_error)
  );

  // Track occupancy
  assign read = en && !buffer_empty;

  always_ff @(posedge clk) begin
    if (rst || empty) begin
      held <= '0;
    end else begin
      held <= held + COUNT_W'(push) - COUNT_W'(leave);
    end
  end

  // Keep the code report of the buffer's head word until it is popped
  assign report_fixed  = buffer_corrected || held_fixed;
  assign report_broken = buffer_error || held_broken;

  always_ff @(posedge clk) begin
    if (rst || empty || read) begin
      held_fixed  <= 1'b0;
      held_broken <= 1'b0;
    end else begin
      held_fixed  <= report_fixed;
      held_broken <= report_broken;
    end
  end

  // Advance the read pipeline unless the output or a waiting SOF holds it.
  // The two stages ahead of the head set the four cycles from push to head
  // that the test-frame and grant timing are built on.
  assign head_blocked = head_valid && head.sof && !(state == WAIT_SOF && granted);
  assign out_free = !out_valid || out.ready;
  assign en = out_free && !head_blocked;

  always_ff @(posedge clk) begin
    if (rst || empty) begin
      fetch_valid <= 1'b0;
      word_valid  <= 1'b0;
      head_valid  <= 1'b0;
    end else if (en) begin
      fetch_valid <= read;
      word_valid  <= fetch_valid;
      head_valid  <= word_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      fetch        <= buffer_beat;
      fetch_fixed  <= report_fixed;
      fetch_broken <= report_broken;
      word         <= fetch;
      word_fixed   <= fetch_fixed;
      word_broken  <= fetch_broken;
      head         <= word;
    end
  end

  // Check the head beat against the geometry
  assign pixels_before = head.sof ? '0 : pixels;
  assign lines_before = head.sof ? '0 : lines;
  assign pixels_next = pixels_before + (head.half ? WIDTH_W'(1) : WIDTH_W'(2));
  assign line_long = (pixels_before >= geom.width);
  assign line_bad = line_long || head.half || (head.eol && pixels_next != geom.width);
  assign frame_done = head.eol && (lines_before + 1'b1 == geom.height);
  assign leave = en && head_valid;

  always_comb begin
    pass = 1'b0;
    malformed = 1'b0;
    if (leave && (state == IN_FRAME || (state == WAIT_SOF && head.sof))) begin
      malformed = line_bad;
      pass = !line_bad;
    end
  end

  assign early_sof = head_valid && head.sof && (state == IN_FRAME) && !restart;

  always_ff @(posedge clk) begin
    if (rst || restart) begin
      state  <= WAIT_SOF;
      pixels <= '0;
      lines  <= '0;
    end else begin
      if (early_sof) begin
        state <= WAIT_SOF;
      end else if (state == DROPPING && head_valid && head.sof) begin
        state <= WAIT_SOF;
      end else if (malformed) begin
        state <= DROPPING;
      end else if (pass) begin
        state <= frame_done ? WAIT_SOF : IN_FRAME;
        if (head.eol) begin
          pixels <= '0;
          lines  <= lines_before + 1'b1;
        end else begin
          pixels <= pixels_next;
          lines  <= lines_before;
        end
      end

      // An outside abort wins over a beat that passes in the same cycle
      if (seq.drop && state == IN_FRAME && !early_sof && !(pass && frame_done)) begin
        state <= DROPPING;
      end
    end
  end

  // Hold the grant for the waiting SOF
  assign seq.sof_waiting = head_valid && head.sof && (state == WAIT_SOF) && !granted;

  always_ff @(posedge clk) begin
    if (rst || empty) begin
      granted <= 1'b0;
    end else if (seq.grant && seq.sof_waiting) begin
      granted <= 1'b1;
    end else if (leave && head.sof) begin
      granted <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      seq.frame_count <= '0;
    end else if (seq.count_load) begin
      seq.frame_count <= seq.count_value + 32'(seq.grant);
    end else if (seq.grant) begin
      seq.frame_count <= seq.frame_count + 1'b1;
    end
  end

  assign seq.line_count = lines;

  // Drive the output register
  always_ff @(posedge clk) begin
    if (rst || restart) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= pass;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out.sof  <= head.sof;
      out.eol  <= head.eol;
      out.data <= head.data;
    end
  end

  assign out.valid  = out_valid;
  assign frame.idle = (state != IN_FRAME) && !out_valid;

  // Report events one cycle later
  always_ff @(posedge clk) begin
    if (rst) begin
      seq.frame_start <= 1'b0;
      seq.frame_end <= 1'b0;
      seq.frame_abort <= 1'b0;
      fault.fault <= '0;
      fault.corrected <= '0;
    end else begin
      seq.frame_start <= pass && head.sof;
      seq.frame_end <= pass && frame_done;
      seq.frame_abort <= malformed || early_sof;
      fault.fault <= '0;
      fault.fault[FLT_EB_OVERFLOW] <= overflow;
      fault.fault[FLT_MALFORMED] <= malformed || early_sof;
      fault.fault[FLT_ECC_DATA] <= en && word_valid && word_broken;
      fault.corrected <= CORR_W'(en && word_valid && word_fixed);
    end
  end

endmodule
