// Statistics unit testbench

module tb_stats;
  import klt_pkg::*;

  localparam int unsigned CLOCK_NS = 3;
  localparam int unsigned LANE_W = 3 * PIX_W;
  localparam int unsigned WORD_W = 4 * STATS_SUM_W;
  localparam int unsigned QUIET_CYCLES = 64;
  localparam int unsigned BIN_SHIFT = 14;
  localparam int unsigned MOVE_CHECK_CYCLES = 9;
  localparam int unsigned MOVE_WRITE_CYCLES = 8;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLOCK_NS / 2.0) clk = !clk;

  // Run settings
  int unsigned seed;
  string vectors;
  int unsigned in_gap;
  int unsigned ready_drop;
  int unsigned read_gap;
  int unsigned read_delay;
  int flush_frame;
  int move_flush_frame;
  int unsigned move_flush_delay;
  int reset_frame;
  int unsigned unread_mask;
  int unsigned expect_hold;
  int unsigned release_with_read;
  int unsigned sof_delay;
  int unsigned watchdog;
  string inject;
  string inject_target;
  string inject_expect;
  int inject_frame;
  int unsigned inject_bit;
  logic uncorrectable;
  inj_target_e armed_target;
  longint unsigned cycle;
  int unsigned errors_seen;

  // Design under test
  geom_cfg_t geom;
  stats_cfg_t cfg;
  inj_req_t inj;
  logic inj_done;
  klt_frame_if frame ();
  klt_pix_if #(.LANE_W(LANE_W)) pix ();
  klt_stats_if rd ();
  klt_fault_if fault ();

  // Flush from a cut or from the modelled recovery
  logic cut_flush;
  logic recovery_flush;
  assign frame.flush = cut_flush || recovery_flush;

  // Normal frame end from the sequencer model
  logic frame_done;
  logic done_owed;
  logic [2:0] done_history;

  klt_stats u_stats (
      .clk       (clk),
      .rst       (rst),
      .geom      (geom),
      .cfg       (cfg),
      .frame     (frame),
      .in        (pix),
      .frame_done(frame_done),
      .rd        (rd),
      .inj       (inj),
      .inj_done  (inj_done),
      .fault     (fault)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(watchdog)) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Vectors
  typedef struct {
    int unsigned            width;
    int unsigned            height;
    int unsigned            bayer;
    int unsigned            zone_w;
    int unsigned            zone_h;
    int unsigned            clip;
    logic [1:0][LANE_W-1:0] pairs[$];
    logic [WORD_W-1:0]      words[STATS_WORDS];
  } frame_t;

  frame_t frames[$];

  task automatic load_vectors();
    int handle;
    string kind;
    frame_t current;
    logic have_frame;
    int unsigned word_count;
    have_frame = 1'b0;
    word_count = 0;
    handle = $fopen(vectors, "r");
    if (handle == 0) $fatal(1, "cannot open %s", vectors);
    while ($fscanf(
        handle, "%s", kind
    ) == 1) begin
      case (kind)
        "F": begin
          if (have_frame && word_count != STATS_WORDS)
            $fatal(1, "frame %0d short of words", frames.size());
          if (have_frame) frames.push_back(current);
          current.pairs = {};
          current.words = '{default: '0};
          word_count = 0;
          void'($fscanf(
              handle,
              "%d %d %d %d %d %d",
              current.width,
              current.height,
              current.bayer,
              current.zone_w,
              current.zone_h,
              current.clip
          ));
          have_frame = 1'b1;
        end
        "P": begin
          logic [2*LANE_W-1:0] value;
          void'($fscanf(handle, "%h", value));
          current.pairs.push_back(value);
        end
        "W": begin
          if (word_count >= STATS_WORDS) $fatal(1, "more than %0d words in a frame", STATS_WORDS);
          void'($fscanf(handle, "%h", current.words[word_count]));
          word_count++;
        end
        default: $fatal(1, "bad vector line kind %s", kind);
      endcase
    end
    if (have_frame && word_count != STATS_WORDS)
      $fatal(1, "frame %0d short of words", frames.size());
    if (have_frame) frames.push_back(current);
    $fclose(handle);
    foreach (frames[index]) begin
      if (frames[index].pairs.size() != frames[index].width * frames[index].height / 2) begin
        $fatal(1, "frame %0d: %0d pairs for %0dx%0d", index, frames[index].pairs.size(),
               frames[index].width, frames[index].height);
      end
    end
    $display("loaded %0d frames from %s", frames.size(), vectors);
  endtask

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Expected banks in readout order
  typedef struct {
    int unsigned frame_number;
    logic        loose;
    frame_t      info;
  } bank_t;

  bank_t banks_expected[$];

  // Bin of a pixel, from the luma weights of the specification
  function automatic int unsigned luma_bin(logic [LANE_W-1:0] lane);
    int unsigned red;
    int unsigned green;
    int unsigned blue;
    red   = lane[PIX_W-1:0];
    green = lane[2*PIX_W-1:PIX_W];
    blue  = lane[3*PIX_W-1:2*PIX_W];
    return (LUMA_WEIGHT_R * red + LUMA_WEIGHT_G * green + LUMA_WEIGHT_B * blue) >> BIN_SHIFT;
  endfunction

  // Histogram flip: the bin hit, the pair that hits it again, and when
  logic hist_watch;
  int unsigned hist_frame;
  int unsigned hist_bin;
  int unsigned inject_pair;
  int rehit_pair;
  int unsigned pair_taken;
  longint unsigned inject_cycle;
  longint unsigned rehit_cycle;
  longint unsigned inj_done_cycle;
  longint unsigned last_pair_cycle;
  longint unsigned hist_last_cycle;

  always @(posedge clk) begin
    if (!rst && pix.valid && pix.ready) begin
      pair_taken = pix.sof ? 0 : pair_taken + 1;
      if (hist_watch && pair_taken == inject_pair) inject_cycle = cycle;
      if (hist_watch && rehit_pair >= 0 && pair_taken == rehit_pair) rehit_cycle = cycle;
      if (pix.eol) last_pair_cycle = cycle;
    end
  end

  // Fault and injection monitors
  int unsigned corrected_total;
  int unsigned data_faults;
  int unsigned inj_done_count;
  longint unsigned data_fault_cycles[$];
  longint unsigned read_error_cycles[$];
  logic recovery_due;
  int unsigned recovery_wait;

  always @(posedge clk) begin
    if (!rst) begin
      if ($isunknown({frame.idle, rd.bank_valid, inj_done, fault.fault, fault.corrected})) begin
        if (errors_seen < 20)
          $error(
              "unknown value on an output: idle %b bank_valid %b fault %h",
              frame.idle,
              rd.bank_valid,
              fault.fault
          );
        errors_seen++;
      end
      corrected_total += fault.corrected;
      if (fault.fault[FLT_ECC_DATA]) begin
        data_faults++;
        data_fault_cycles.push_back(cycle);
        $display("[%0d] ECC_DATA raised", cycle);
      end
      if ((fault.fault & ~(FAULT_W'(1) << FLT_ECC_DATA)) != '0) begin
        if (errors_seen < 20) $error("fault bits %h raised", fault.fault);
        errors_seen++;
      end
      if (inj_done) begin
        inj_done_count++;
        inj_done_cycle = cycle;
        if (!inj.arm || inj.target != armed_target) begin
          $error("inj_done with arm %b target %0d", inj.arm, inj.target);
          errors_seen++;
        end
        inj.arm <= 1'b0;
        $display("[%0d] injection applied", cycle);
      end
    end
  end

  // Check the grant rule and the bank order against the frames sent
  int unsigned frames_complete;
  int unsigned banks_announced;
  logic idle_before;
  logic sof_before;
  logic bank_valid_before;
  logic bank_before;
  logic release_before;
  logic in_frame;

  always @(posedge clk) begin
    if (rst) begin
      banks_announced <= 0;
      idle_before <= 1'b0;
      sof_before <= 1'b0;
      bank_valid_before <= 1'b0;
      bank_before <= 1'b0;
      release_before <= 1'b0;
    end else begin
      if (rd.bank_valid && (!bank_valid_before || rd.bank != bank_before || release_before)) begin
        banks_announced <= banks_announced + 1;
      end
      if (done_history[2] && inject == "none" && banks_announced < frames_complete) begin
        $error("frame end with %0d banks announced for %0d completed frames", banks_announced,
               frames_complete);
        errors_seen++;
      end
      if (idle_before && !frame.idle && !sof_before) begin
        if (errors_seen < 20) $error("idle fell with no frame started");
        errors_seen++;
      end
      if (pix.valid && pix.ready && !pix.sof && frame.idle && in_frame) begin
        if (errors_seen < 20) $error("idle high while a frame is in the unit");
        errors_seen++;
      end
      idle_before <= frame.idle;
      sof_before <= pix.valid && pix.ready && pix.sof;
      bank_valid_before <= rd.bank_valid;
      bank_before <= rd.bank;
      release_before <= rd.release_bank;
    end
  end

  // End a frame normally once the unit is idle after its last pair and no
  // flush is pending; a flush ends the owed frame aborted instead
  always @(posedge clk) begin
    frame_done   <= 1'b0;
    done_history <= {done_history[1:0], frame_done};
    if (rst || frame.flush) begin
      done_owed <= 1'b0;
    end else if (done_owed && frame.idle && !recovery_due && !frame_done) begin
      frame_done <= 1'b1;
      done_owed  <= 1'b0;
    end
  end

  // Trace the handshakes on request
  logic trace;

  always @(posedge clk) begin
    if (trace && !rst) begin
      if (frame.idle != idle_before) $display("[%0d] idle %b", cycle, frame.idle);
      if (rd.bank_valid != bank_valid_before)
        $display("[%0d] bank_valid %b bank %b", cycle, rd.bank_valid, rd.bank);
      if (pix.valid && pix.ready && pix.sof) $display("[%0d] sof taken", cycle);
      if (rd.release_bank) $display("[%0d] release_bank", cycle);
    end
  end

  // Reader: waits for a bank, reads words 0 to 255 with gaps, then releases it
  typedef enum int unsigned {
    READ_WAIT,
    READ_DELAY,
    READ_WORDS,
    READ_DRAIN,
    READ_RELEASE,
    READ_AFTER,
    READ_SETTLE
  } read_state_e;

  read_state_e read_state;
  bank_t reading;
  logic reading_bank;
  int unsigned read_address;
  int unsigned read_count;
  int unsigned banks_read;
  int unsigned words_checked;
  int unsigned word_mismatches;
  int unsigned loose_mismatches;
  int unsigned read_errors;
  int unsigned read_fixed;
  logic [1:0] pipe_valid;
  logic [1:0][STATS_ADDR_W-1:0] pipe_address;

  task automatic reader_reset();
    read_state = READ_WAIT;
    rd.rd_en = 1'b0;
    rd.rd_addr = '0;
    rd.release_bank = 1'b0;
    pipe_valid = '0;
    pipe_address = '0;
  endtask

  // A RAM word with a double flip comes back as stored: the flips on bins 0
  // and 1 of the first codeword, none on its check bits
  int unsigned ram_events;

  task automatic check_ram_word(input int unsigned address, input logic [WORD_W-1:0] want);
    logic [WORD_W-1:0] flipped;
    flipped = want;
    if (inject_bit < 2 * STATS_SUM_W) flipped[inject_bit] = !flipped[inject_bit];
    if (inject == "double" && inject_bit + 1 < 2 * STATS_SUM_W)
      flipped[inject_bit+1] = !flipped[inject_bit+1];
    if (rd.rd_error && rd.rd_data !== flipped) begin
      $error("broken word %0d: %h, expected %h", address, rd.rd_data, flipped);
      errors_seen++;
    end
  endtask

  // Count the corrections and errors of the readout, which a RAM flip puts on
  // the first histogram word of the armed frame only
  task automatic note_ram_event(input int unsigned address);
    if (reading.frame_number != inject_frame || address != STATS_ZONES) begin
      $error(
          "corrected %0d, rd_error %b on word %0d of frame %0d, expected on word %0d of frame %0d",
          rd.rd_corrected, rd.rd_error, address, reading.frame_number, STATS_ZONES, inject_frame);
      errors_seen++;
    end
    ram_events++;
  endtask

  task automatic check_read(input int unsigned address);
    logic [WORD_W-1:0] want;
    want = reading.info.words[address];
    words_checked++;
    read_fixed += rd.rd_corrected;
    if (inject_target == "ram" && (rd.rd_corrected != 0 || rd.rd_error)) note_ram_event(address);
    if (rd.rd_corrected > 1 || (rd.rd_corrected != 0 && (inject != "single" || uncorrectable))) begin
      $error("rd_corrected %0d on word %0d with a %s flip", rd.rd_corrected, address, inject);
      errors_seen++;
    end
    if (rd.rd_error) begin
      read_errors++;
      read_error_cycles.push_back(cycle);
      $display("[%0d] rd_error on word %0d of bank %0d", cycle, address, banks_read);
      if (!uncorrectable) begin
        $error("rd_error on word %0d without a double flip", address);
        errors_seen++;
      end
      if (inject_target == "ram") check_ram_word(address, want);
    end else if (rd.rd_data !== want) begin
      if (reading.loose) begin
        loose_mismatches++;
      end else begin
        word_mismatches++;
        if (errors_seen < 20) begin
          $error("frame %0d word %0d: %h, expected %h", reading.frame_number, address, rd.rd_data,
                 want);
        end
        errors_seen++;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst) begin
      reader_reset();
    end else begin
      // Check the word read two cycles ago
      if (pipe_valid[1]) check_read(pipe_address[1]);
      pipe_valid[1] = pipe_valid[0];
      pipe_address[1] = pipe_address[0];
      pipe_valid[0] = 1'b0;
      rd.rd_en = 1'b0;

      case (read_state)
        READ_WAIT: begin
          if (rd.bank_valid) begin
            reading_bank = rd.bank;
            if (banks_expected.size() == 0) begin
              $error("bank %b announced with no frame to match", rd.bank);
              errors_seen++;
              reading.frame_number = 0;
              reading.loose = 1'b1;
              reading.info = frames[0];
            end else begin
              reading = banks_expected.pop_front();
            end
            read_count   = read_delay;
            read_address = 0;
            read_state   = READ_DELAY;
            if (unread_mask[banks_read%32]) begin
              $display("[%0d] bank %b of frame %0d released unread", cycle, rd.bank,
                       reading.frame_number);
              read_state = READ_RELEASE;
            end
          end
        end
        READ_DELAY: begin
          if (read_count == 0) read_state = READ_WORDS;
          else read_count--;
        end
        READ_WORDS: begin
          if (!chance(read_gap)) begin
            rd.rd_en = 1'b1;
            rd.rd_addr = STATS_ADDR_W'(read_address);
            pipe_valid[0] = 1'b1;
            pipe_address[0] = STATS_ADDR_W'(read_address);
            read_address++;
            if (read_address == STATS_WORDS) read_state = READ_DRAIN;

            // Release with the last read, which must still see the counts
            if (read_address == STATS_WORDS && release_with_read != 0) begin
              rd.release_bank = 1'b1;
              read_state = READ_AFTER;
            end
          end
        end
        READ_DRAIN: begin
          if (pipe_valid == '0) read_state = READ_RELEASE;
        end
        READ_RELEASE: begin
          rd.release_bank = 1'b1;
          read_state = READ_AFTER;
        end
        READ_SETTLE: begin
          if (pipe_valid == '0) read_state = READ_WAIT;
        end
        default: begin
          rd.release_bank = 1'b0;
          if (rd.bank_valid && rd.bank == reading_bank) begin
            $error("bank_valid still names bank %b in the cycle after its release", reading_bank);
            errors_seen++;
          end
          banks_read++;
          $display("[%0d] bank of frame %0d done: %0d words checked so far", cycle,
                   reading.frame_number, words_checked);
          read_state = pipe_valid == '0 ? READ_WAIT : READ_SETTLE;
        end
      endcase
      if (!rd.bank_valid && read_state inside {READ_DELAY, READ_WORDS, READ_DRAIN}) begin
        $error("bank_valid fell during the readout");
        errors_seen++;
      end
    end
  end

  // Stimulus
  int unsigned hold_cycles;
  int unsigned frames_sent;
  int unsigned frames_lost;

  always @(negedge clk) pix.ready = !chance(ready_drop);

  // Model the recovery that follows an uncorrectable error: a flush two cycles later
  logic stop_frame;

  always @(posedge clk) begin
    if (!rst && uncorrectable && fault.fault[FLT_ECC_DATA] && !recovery_due) begin
      recovery_due  <= 1'b1;
      recovery_wait <= 1;
    end
  end

  always @(negedge clk) begin
    recovery_flush = 1'b0;
    if (rst) begin
      recovery_due  = 1'b0;
      recovery_wait = 0;
    end else if (recovery_due) begin
      if (recovery_wait == 0) begin
        recovery_flush = 1'b1;
        recovery_due   = 1'b0;
        $display("[%0d] recovery flush", cycle);
        if (in_frame) stop_frame = 1'b1;
        foreach (banks_expected[index]) banks_expected[index].loose = 1'b1;
      end else begin
        recovery_wait--;
      end
    end
  end

  task automatic apply_cfg(input frame_t info);
    geom.width = WIDTH_W'(info.width);
    geom.height = HEIGHT_W'(info.height);
    geom.bayer = bayer_e'(info.bayer[1:0]);
    cfg.zone_w = 8'(info.zone_w);
    cfg.zone_h = 8'(info.zone_h);
    cfg.clip_level = PIX_W'(info.clip);
  endtask

  // Wait for the grant rule: the unit idle, as the sequencer sees it
  task automatic wait_grant();
    while (!frame.idle) begin
      hold_cycles++;
      @(negedge clk);
    end
  endtask

  task automatic wait_quiet();
    int unsigned quiet;
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(negedge clk);
      if (frame.idle && !rd.bank_valid && read_state == READ_WAIT && !recovery_due) quiet++;
      else quiet = 0;
    end
    foreach (banks_expected[index]) begin
      if (banks_expected[index].loose) begin
        $display("[%0d] bank of frame %0d discarded after the error", cycle,
                 banks_expected[index].frame_number);
      end else begin
        $error("bank of frame %0d never announced", banks_expected[index].frame_number);
        errors_seen++;
      end
    end
    banks_expected = {};
  endtask

  // Find the bin that the flip will hit and the first later pixel in it
  task automatic arm_hist(input int unsigned number, input frame_t info, input int unsigned index);
    hist_frame  = number;
    inject_pair = index;
    hist_bin    = luma_bin(info.pairs[index][0]);
    rehit_pair  = -1;
    for (int unsigned later = index + 1; later < info.pairs.size() && rehit_pair < 0; later++) begin
      if (luma_bin(info.pairs[later][0]) == hist_bin || luma_bin(info.pairs[later][1]) == hist_bin)
        rehit_pair = later;
    end
    hist_watch = 1'b1;
    if (rehit_pair >= 0)
      $display("[%0d] bin %0d hit again by pair %0d", cycle, hist_bin, rehit_pair);
    else $display("[%0d] bin %0d never hit again in the frame", cycle, hist_bin);
    if ((inject_expect == "update") != (rehit_pair >= 0)) begin
      $error("the vectors do not give the %s case", inject_expect);
      errors_seen++;
    end
  endtask

  // Send one frame; a cut is a flush, a reset or an injection halfway through
  typedef enum int unsigned {
    CUT_NONE,
    CUT_FLUSH,
    CUT_RESET,
    CUT_INJECT,
    CUT_MOVE
  } cut_e;

  task automatic send_frame(input int unsigned number, input cut_e cut, input logic at_once);
    frame_t info;
    int unsigned pairs_per_line;
    int unsigned cut_at;
    info = frames[number];
    pairs_per_line = info.width / 2;
    cut_at = info.pairs.size() / 2 + 3;
    if (!at_once) begin
      wait_grant();
      apply_cfg(info);
      @(negedge clk);
      repeat (sof_delay) @(negedge clk);
    end
    in_frame   = 1'b1;
    stop_frame = 1'b0;
    for (int unsigned index = 0; index < info.pairs.size(); index++) begin
      while (chance(
          in_gap
      )) begin
        pix.valid = 1'b0;
        @(negedge clk);
      end
      if (stop_frame) break;

      // Arm the flip halfway through the frame; a histogram flip waits for an
      // empty pipeline, so that it lands on lane 0 of this pair
      if (index == cut_at && cut == CUT_INJECT) begin
        if (inject_target == "hist") begin
          pix.valid = 1'b0;
          repeat (8) @(negedge clk);
          arm_hist(number, info, index);
        end
        inj.arm = 1'b1;
        inj.double_flip = (inject == "double");
        inj.target = armed_target;
        inj.bit_index = INJ_BIT_W'(inject_bit);
        $display("[%0d] %s flip of bit %0d armed in frame %0d", cycle, inject, inject_bit, number);
      end

      // Reset with the stream stopped
      if (index == cut_at && cut == CUT_RESET) begin
        pix.valid = 1'b0;
        rst = 1'b1;
        in_frame = 1'b0;
        banks_expected = {};
        frames_complete = 0;
        frames_lost++;
        $display("[%0d] reset in frame %0d after %0d pairs", cycle, number, index);
        repeat (3) @(negedge clk);
        return;
      end

      pix.valid = 1'b1;
      pix.sof   = (index == 0);
      pix.eol   = ((index % pairs_per_line) == pairs_per_line - 1);
      pix.data  = info.pairs[index];

      // Flush for one cycle with a pair on the stream
      if (index == cut_at && cut == CUT_FLUSH) begin
        cut_flush = 1'b1;
        in_frame  = 1'b0;
        frames_lost++;
        $display("[%0d] flush in frame %0d with pair %0d on the stream", cycle, number, index);
        @(negedge clk);
        cut_flush = 1'b0;
        pix.valid = 1'b0;
        return;
      end

      do @(posedge clk); while (!pix.ready);
      @(negedge clk);
      pix.valid = 1'b0;
    end
    pix.valid  = 1'b0;
    in_frame   = 1'b0;
    hist_watch = 1'b0;
    if (cut == CUT_INJECT) hist_last_cycle = last_pair_cycle;
    if (stop_frame) begin
      frames_lost++;
      $display("[%0d] frame %0d cut by the recovery flush", cycle, number);
      return;
    end
    // Flush while the histogram waits for the RAM or moves into it
    if (cut == CUT_MOVE) begin
      repeat (move_flush_delay) @(negedge clk);
      cut_flush = 1'b1;
      frames_lost++;
      $display("[%0d] flush %0d cycles after the last pair of frame %0d", cycle, move_flush_delay,
               number);
      @(negedge clk);
      cut_flush = 1'b0;
      return;
    end

    banks_expected.push_back('{frame_number: number, loose: 1'b0, info: info});
    frames_complete++;
    done_owed = 1'b1;
    frames_sent++;
    $display("[%0d] frame %0d sent: %0dx%0d zone %0dx%0d clip %0d", cycle, number, info.width,
             info.height, info.zone_w, info.zone_h, info.clip);
  endtask

  // Leave reset with the next frame configured; its first pair comes at once when the unit is idle
  task automatic leave_reset(input int unsigned number);
    logic at_once;
    apply_cfg(frames[number]);
    rst = 1'b0;
    at_once = frame.idle;
    if (rd.bank_valid) begin
      $error("bank_valid high after reset");
      errors_seen++;
    end
    if (at_once) $display("[%0d] first pair in the first cycle after reset", cycle);
    else $display("[%0d] unit not idle in the first cycle after reset", cycle);
    send_frame(number, CUT_NONE, at_once);
  endtask

  task automatic run_frames();
    int unsigned number;
    number = 0;
    while (number < frames.size()) begin
      if (int'(number) == inject_frame) begin
        wait_quiet();
        send_frame(number, CUT_INJECT, 1'b0);
        wait_quiet();
      end else if (int'(number) == flush_frame) begin
        send_frame(number, CUT_FLUSH, 1'b0);
      end else if (int'(number) == move_flush_frame) begin
        send_frame(number, CUT_MOVE, 1'b0);
      end else if (int'(number) == reset_frame && number + 1 < frames.size()) begin
        send_frame(number, CUT_RESET, 1'b0);
        number++;
        leave_reset(number);
      end else begin
        send_frame(number, CUT_NONE, 1'b0);
      end
      number++;
    end
  endtask

  // A histogram flip raises exactly one ECC_DATA: at the next update of its
  // bin, two cycles after that count is read, or else at the move, which reads
  // four bins a cycle from the sixth cycle after the last pair
  task automatic judge_hist();
    longint unsigned want_cycle;
    $display("histogram %s flip of bit %0d in bin %0d: %0d ECC_DATA, %0d rd_error, %0d corrected",
             inject, inject_bit, hist_bin, data_faults, read_errors, corrected_total);
    if (inj_done_count != 1 || inj_done_cycle != inject_cycle + 4) begin
      $error("%0d flips applied, at cycle %0d for the pair taken at %0d", inj_done_count,
             inj_done_cycle, inject_cycle);
      errors_seen++;
    end
    if (corrected_total != 0 || data_faults != 1) begin
      $error("%0d corrections and %0d ECC_DATA, expected none and one", corrected_total,
             data_faults);
      errors_seen++;
    end else if (rehit_pair >= 0) begin
      want_cycle = rehit_cycle + 6;
      if (data_fault_cycles[0] != want_cycle || read_errors != 0) begin
        $error("ECC_DATA at cycle %0d with %0d rd_error, expected at %0d with none",
               data_fault_cycles[0], read_errors, want_cycle);
        errors_seen++;
      end
    end else begin
      want_cycle = hist_last_cycle + MOVE_CHECK_CYCLES + hist_bin / 4;
      if (data_fault_cycles[0] != want_cycle || read_errors != 0) begin
        $error("ECC_DATA at cycle %0d with %0d rd_error, expected at the move in cycle %0d",
               data_fault_cycles[0], read_errors, want_cycle);
        errors_seen++;
      end
    end
  endtask

  // A RAM flip lands in the first word that the armed frame moves, which a
  // single flip leaves corrected and a double flip marks broken
  task automatic judge_ram();
    $display("RAM %s flip of bit %0d: %0d corrected, %0d ECC_DATA, %0d rd_error", inject,
             inject_bit, corrected_total, data_faults, read_errors);
    if (inj_done_count != 1 || inj_done_cycle != hist_last_cycle + MOVE_WRITE_CYCLES) begin
      $error("%0d flips applied, at cycle %0d for the last pair taken at %0d", inj_done_count,
             inj_done_cycle, hist_last_cycle);
      errors_seen++;
    end
    if (inject == "single" &&
        (corrected_total != 1 || read_fixed != 1 || data_faults != 0 || ram_events != 1)) begin
      $error("single flip: %0d corrected, %0d with the words read, %0d ECC_DATA", corrected_total,
             read_fixed, data_faults);
      errors_seen++;
    end
    if (inject == "double" && (corrected_total != 0 || data_faults != 1 || read_errors != 1 ||
                               ram_events != 1 || read_error_cycles[0] != data_fault_cycles[0])) begin
      $error("double flip: %0d corrected, %0d ECC_DATA, %0d rd_error", corrected_total,
             data_faults, read_errors);
      errors_seen++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/stats_tb/vectors/frames.txt";
    if (!$value$plusargs("in_gap=%d", in_gap)) in_gap = 0;
    if (!$value$plusargs("ready_drop=%d", ready_drop)) ready_drop = 0;
    if (!$value$plusargs("read_gap=%d", read_gap)) read_gap = 0;
    if (!$value$plusargs("read_delay=%d", read_delay)) read_delay = 0;
    if (!$value$plusargs("flush_frame=%d", flush_frame)) flush_frame = -1;
    if (!$value$plusargs("move_flush_frame=%d", move_flush_frame)) move_flush_frame = -1;
    if (!$value$plusargs("move_flush_delay=%d", move_flush_delay)) move_flush_delay = 60;
    if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = -1;
    if (!$value$plusargs("unread_mask=%h", unread_mask)) unread_mask = 0;
    if (!$value$plusargs("expect_hold=%d", expect_hold)) expect_hold = 0;
    if (!$value$plusargs("release_with_read=%d", release_with_read)) release_with_read = 0;
    if (!$value$plusargs("sof_delay=%d", sof_delay)) sof_delay = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    if (!$value$plusargs("inject=%s", inject)) inject = "none";
    if (!$value$plusargs("inject_frame=%d", inject_frame)) inject_frame = -1;
    if (!$value$plusargs("inject_target=%s", inject_target)) inject_target = "bank";
    if (!$value$plusargs("inject_expect=%s", inject_expect)) inject_expect = "none";
    if (!$value$plusargs("inject_bit=%d", inject_bit)) begin
      if (inject_target == "hist") inject_bit = $urandom_range(inject == "double" ? 32 : 33);
      else if (inject_target == "ram") inject_bit = $urandom_range(inject == "double" ? 70 : 71);
      else inject_bit = $urandom_range(18);
    end
    case (inject_target)
      "hist":  armed_target = INJ_STATS_HIST;
      "ram":   armed_target = INJ_HIST_RAM;
      default: armed_target = INJ_STATS_BANK;
    endcase
    uncorrectable = inject == "double" || (inject == "single" && inject_target == "hist");
    trace = $test$plusargs("trace");
    $display("tb_stats: seed %0d in_gap %0d%% ready_drop %0d%% read_gap %0d%% read_delay %0d",
             seed, in_gap, ready_drop, read_gap, read_delay);

    cycle = 0;
    errors_seen = 0;
    corrected_total = 0;
    read_fixed = 0;
    data_faults = 0;
    inj_done_count = 0;
    frames_complete = 0;
    frames_sent = 0;
    frames_lost = 0;
    hold_cycles = 0;
    banks_read = 0;
    words_checked = 0;
    word_mismatches = 0;
    loose_mismatches = 0;
    read_errors = 0;
    in_frame = 1'b0;
    stop_frame = 1'b0;
    hist_watch = 1'b0;
    hist_frame = 0;
    hist_bin = 0;
    inject_pair = 0;
    rehit_pair = -1;
    pair_taken = 0;
    inject_cycle = 0;
    rehit_cycle = 0;
    inj_done_cycle = 0;
    ram_events = 0;
    last_pair_cycle = 0;
    hist_last_cycle = 0;
    geom = '0;
    cfg = '0;
    inj = '0;
    cut_flush = 1'b0;
    recovery_flush = 1'b0;
    recovery_due = 1'b0;
    frame_done = 1'b0;
    done_owed = 1'b0;
    done_history = '0;
    recovery_wait = 0;
    pix.valid = 1'b0;
    pix.ready = 1'b1;
    pix.sof = 1'b0;
    pix.eol = 1'b0;
    pix.data = '0;
    reader_reset();
    load_vectors();
    apply_cfg(frames[0]);

    repeat (4) @(negedge clk);
    rst = 1'b0;

    // Arm a wrong target first, which must flip nothing
    if (inject != "none") begin
      inj.arm = 1'b1;
      inj.double_flip = 1'b1;
      inj.target = INJ_DMA_STATS;
      inj.bit_index = '0;
    end

    run_frames();
    wait_quiet();

    // Wait out a late bank that no frame asked for
    repeat (200) @(negedge clk);

    // Judge the injection
    if (inject != "none" && inject_target == "hist") begin
      judge_hist();
    end else if (inject != "none" && inject_target == "ram") begin
      judge_ram();
    end else if (inject == "single") begin
      $display("single flip: %0d corrections, %0d with the words read, %0d ECC_DATA",
               corrected_total, read_fixed, data_faults);
      if (inj_done_count != 1 || corrected_total == 0 || data_faults != 0
          || read_fixed != corrected_total) begin
        $error("single flip: %0d applied, %0d corrected, %0d with the words read, %0d ECC_DATA",
               inj_done_count, corrected_total, read_fixed, data_faults);
        errors_seen++;
      end
    end else if (inject == "double") begin
      $display("double flip: %0d ECC_DATA, %0d rd_error, %0d loose mismatches", data_faults,
               read_errors, loose_mismatches);
      if (inj_done_count != 1 || data_faults == 0 || corrected_total != 0) begin
        $error("double flip: %0d applied, %0d ECC_DATA, %0d corrected", inj_done_count,
               data_faults, corrected_total);
        errors_seen++;
      end
      foreach (read_error_cycles[index]) begin
        logic matched;
        matched = 1'b0;
        foreach (data_fault_cycles[other]) begin
          if (data_fault_cycles[other] + 4 >= read_error_cycles[index] &&
              data_fault_cycles[other] <= read_error_cycles[index] + 4)
            matched = 1'b1;
        end
        if (!matched) begin
          $error("rd_error at cycle %0d without ECC_DATA", read_error_cycles[index]);
          errors_seen++;
        end
      end
    end else if (corrected_total != 0 || data_faults != 0 || inj_done_count != 0) begin
      $error("%0d corrections, %0d ECC_DATA, %0d injections without injection", corrected_total,
             data_faults, inj_done_count);
      errors_seen++;
    end
    if (expect_hold != 0 && hold_cycles == 0) begin
      $error("the reader never held a frame back");
      errors_seen++;
    end

    $display("%0d frames sent, %0d cut, %0d banks read, %0d words checked, %0d wrong", frames_sent,
             frames_lost, banks_read, words_checked, word_mismatches);
    $display("%0d cycles held by idle", hold_cycles);
    if (errors_seen != 0) $fatal(1, "%0d checks failed", errors_seen);
    $display("%0d cycles", cycle);
    $display("PASS");
    $finish;
  end

endmodule
