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
    input  logic              [ 1:0] s_axis_tdest,
           klt_seq_if.ingress        seq,
           klt_frame_if.unit         frame,
           klt_exp_if.src            out,
           klt_fault_if.src          fault,
    input  inj_req_t                 inj,
    output logic                     inj_done
);

  localparam int unsigned COUNT_W = $clog2(EB_DEPTH + 1);
  localparam int unsigned WORD_W = 2 * RAW_W + 3 + EXP_W;
  localparam int unsigned CODE_W = WORD_W + RAM_CHECK_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(EB_DEPTH);
  localparam int unsigned LONGER = MAX_EXPOSURES - 1;
  localparam int unsigned ROOM_W = $clog2(2 * STORE_WORDS + 1);
  localparam logic [ROOM_W-1:0] POOL_TWO = ROOM_W'(2 * STORE_WORDS);
  localparam logic [ROOM_W-1:0] POOL_THREE = ROOM_W'(STORE_WORDS);

  typedef enum logic [1:0] {
    WAIT_SOF,
    IN_FRAME,
    DROPPING
  } check_state_e;

  typedef struct packed {
    logic                  sof;
    logic                  eol;
    logic                  half;
    logic [EXP_W-1:0]      exposure;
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
  logic [EXP_W-1:0] gen_exposure;
  logic [1:0][RAW_W-1:0] gen_data;
  beat_t gen_beat;
  beat_t push_beat;

  // Gate and occupancy
  logic in_start;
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
  logic head_start;
  logic head_blocked;
  logic [EXP_W-1:0] exposure;
  logic [EXP_W-1:0] config_last;
  logic [EXP_W-1:0] last;
  logic [EXP_W-1:0] last_q;
  logic [WIDTH_W-1:0] pixels;
  logic [WIDTH_W-1:0] pixels_before;
  logic [WIDTH_W-1:0] pixels_next;
  logic line_open;
  logic [EXP_W-1:0] line_exposure;
  logic [MAX_EXPOSURES-1:0] started;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines_base;
  logic [HEIGHT_W-1:0] lines_before;
  logic [HEIGHT_W-1:0] quad_lines;
  logic started_self;
  logic started_prior;
  logic parity;
  logic [LONGER-1:0][1:0][ROOM_W-1:0] room;
  logic [LONGER-1:0][1:0][ROOM_W-1:0] room_base;
  logic [ROOM_W-1:0] room_self;
  logic [ROOM_W-1:0] pool;
  logic line_long;
  logic line_bad;
  logic index_bad;
  logic switch_bad;
  logic order_bad;
  logic room_bad;
  logic quad_bad;
  logic quad_ready;
  logic beat_bad;
  logic malformed;
  logic drop_frame;
  logic pass;
  logic frame_done;
  logic early_sof;
  logic out_valid;
  logic out_free;
  logic unused_inputs;

  assign unused_inputs = ^{s_axis_tdata[31:28], s_axis_tdata[15:12], buffer_full, stored};
  assign config_last = (cfg.exposures == '0) ? '0 : cfg.exposures - 1'b1;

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
    in_beat.exposure <= s_axis_tdest;
    in_beat.data[0] <= s_axis_tdata[RAW_W-1:0];
    in_beat.data[1] <= (s_axis_tkeep == 4'b0011) ? '0 : s_axis_tdata[16+:RAW_W];
  end

  // Generate the test frame. Beats stop being formed at 1,023 held pairs, and
  // the beat formed one cycle earlier still fits, so a late grant only slows it.
  assign gen_hold = held >= FULL - 1'b1;

  klt_ingress_gen u_generator (
      .clk      (clk),
      .rst      (rst),
      .start    (seq.test_start),
      .stop     (restart),
      .hold     (gen_hold),
      .geom     (geom),
      .pattern  (cfg.test_pattern),
      .exposures(cfg.exposures),
      .pair     (cfg.test_pair),
      .busy     (gen_busy),
      .valid    (gen_valid),
      .sof      (gen_sof),
      .eol      (gen_eol),
      .exposure (gen_exposure),
      .data     (gen_data)
  );

  assign gen_beat = '{
          sof: gen_sof,
          eol: gen_eol,
          half: 1'b0,
          exposure: gen_exposure,
          data: gen_data
      };

  // Drop sensor beats from the test start to the first frame SOF after the
  // test frame's end in the pipeline. Resuming earlier would leave the sensor
  // SOF waiting at the head through the drain, which overflows a wide frame.
  assign resume = testing && test_over && !gen_busy && in_beat.sof && in_beat.exposure == '0;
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

  // Open the gate at a frame SOF while running
  assign in_start = in_beat.sof && in_beat.exposure == '0;

  always_comb begin
    push_request = 1'b0;
    if (gen_valid) begin
      push_request = !empty;
    end else if (sensor_valid && !empty) begin
      if (gate_open) begin
        push_request = !(in_start && !seq.run);
      end else begin
        push_request = in_start && seq.run && !overflowed;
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
      if (gate_open && in_start && !seq.run) begin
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
  assign head_start = head.sof && head.exposure == '0;
  assign head_blocked = head_valid && head_start && !granted;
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

  // Select the state of the head beat's exposure. A frame SOF starts from
  // cleared state, and an index past the last exposure reads as unstarted.
  assign exposure = head.exposure;
  assign last = head_start ? config_last : last_q;
  assign lines_base = head_start ? '0 : lines;
  assign pixels_before = head_start ? '0 : pixels;
  assign line_open = pixels_before != '0;

  always_comb begin
    lines_before  = '0;
    started_self  = 1'b0;
    started_prior = 1'b1;
    for (int index = 0; index < MAX_EXPOSURES; index++) begin
      if (exposure == EXP_W'(index)) begin
        lines_before = lines_base[index];
        started_self = started[index];
        if (index > 0) started_prior = started[index-1];
      end
    end
  end

  // Check the line against the geometry
  assign pixels_next = pixels_before + (head.half ? WIDTH_W'(1) : WIDTH_W'(2));
  assign line_long = (pixels_before >= geom.width);
  assign line_bad = line_long || head.half || (head.eol && pixels_next != geom.width);
  assign frame_done = head.eol && exposure == last && (lines_before + 1'b1 == geom.height);

  // Check the exposure order
  assign index_bad = exposure > last;
  assign switch_bad = line_open && exposure != line_exposure;
  assign order_bad = head.sof ? (started_self || !started_prior) :
      (!started_self || lines_before == geom.height);

  // Check the stagger rules. A pool's room is P + Q less the pool index of
  // its next word, so it is counted up and down instead of comparing 21-bit
  // word counts.
  assign parity = lines_before[0];
  assign pool = (config_last == EXP_W'(1)) ? POOL_TWO : POOL_THREE;
  assign room_base = head_start ? {(2 * LONGER) {pool}} : room;
  assign room_self = exposure[0] ? room_base[1][parity] : room_base[0][parity];
  assign room_bad = exposure < last && room_self == '0;
  assign quad_lines = lines_before | HEIGHT_W'(1);

  always_comb begin
    quad_ready = 1'b1;
    for (int index = 0; index < LONGER; index++) begin
      if (EXP_W'(index) < last && lines_base[index] <= quad_lines) quad_ready = 1'b0;
    end
  end

  assign quad_bad = exposure == last && last != '0 && !line_open && !quad_ready;

  // Judge the beat
  assign beat_bad = line_bad ||
      (!head_start && (index_bad || switch_bad || order_bad || room_bad || quad_bad));
  assign leave = en && head_valid;
  assign early_sof = head_valid && head_start && (state == IN_FRAME) && !restart;

  // Take an outside abort from the grant on. The granted SOF is still at the
  // head in the cycle after the grant, and the beat that leaves in the abort
  // cycle is dropped with the rest, so nothing of the frame follows the
  // flush. A granted SOF that cannot leave then is dropped when it does.
  assign drop_frame = seq.drop && (state == IN_FRAME || granted) && !early_sof;

  always_comb begin
    pass = 1'b0;
    malformed = 1'b0;
    if (leave && (state == IN_FRAME || (state == WAIT_SOF && head_start))) begin
      malformed = beat_bad;
      pass = !beat_bad && !drop_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || restart) begin
      state  <= WAIT_SOF;
      pixels <= '0;
      lines  <= '0;
    end else begin
      if (early_sof) begin
        state <= WAIT_SOF;
      end else if (state == DROPPING && head_valid && head_start && !granted) begin
        state <= WAIT_SOF;
      end else if (malformed) begin
        state <= DROPPING;
      end else if (pass) begin
        state <= frame_done ? WAIT_SOF : IN_FRAME;
        lines <= lines_base;
        if (head.eol) begin
          pixels <= '0;
          for (int index = 0; index < MAX_EXPOSURES; index++) begin
            if (exposure == EXP_W'(index)) lines[index] <= lines_before + 1'b1;
          end
        end else begin
          pixels <= pixels_next;
        end
      end

      if (drop_frame) state <= DROPPING;
    end
  end

  // Track the exposures of the frame
  always_ff @(posedge clk) begin
    if (rst) begin
      last_q <= '0;
    end else if (pass && head_start) begin
      last_q <= config_last;
    end
  end

  always_ff @(posedge clk) begin
    if (pass) begin
      line_exposure <= exposure;
      if (head_start) begin
        started <= MAX_EXPOSURES'(1);
      end else if (head.sof) begin
        for (int index = 1; index < MAX_EXPOSURES; index++) begin
          if (exposure == EXP_W'(index)) started[index] <= 1'b1;
        end
      end
    end
  end

  // Count the room of each pool. A beat of a longer exposure takes a word,
  // and a beat of the last exposure in an odd row frees one in every pool.
  always_ff @(posedge clk) begin
    if (pass) begin
      room <= room_base;
      for (int index = 0; index < LONGER; index++) begin
        if (exposure == EXP_W'(index) && exposure < last) begin
          room[index][parity] <= room_self - 1'b1;
        end else if (exposure == last && last != '0 && parity) begin
          room[index][0] <= room_base[index][0] + 1'b1;
          room[index][1] <= room_base[index][1] + 1'b1;
        end
      end
    end
  end

  // Hold the grant for the waiting SOF
  assign seq.sof_waiting = head_valid && head_start && (state == WAIT_SOF) && !granted;

  always_ff @(posedge clk) begin
    if (rst || empty) begin
      granted <= 1'b0;
    end else if (seq.grant && seq.sof_waiting) begin
      granted <= 1'b1;
    end else if (leave && head_start) begin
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

  always_comb begin
    seq.line_count = '0;
    for (int index = 0; index < MAX_EXPOSURES; index++) begin
      if (last_q == EXP_W'(index)) seq.line_count = lines[index];
    end
  end

  // Drive the output register. An outside abort also empties it, because its
  // beat can only belong to the aborted frame.
  always_ff @(posedge clk) begin
    if (rst || restart || seq.drop) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= pass;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out.sof      <= head.sof;
      out.eol      <= head.eol;
      out.exposure <= head.exposure;
      out.data     <= head.data;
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
      seq.frame_start <= pass && head_start;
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
