// Colour unit testbench

// Gamma macro of copy 0, by the path of the RAM wrapper's macro
`define GAMMA_TILE(
    b, h) u_color.u_gamma.g_copy[0].g_half[h].b.g_macros.g_row[0].g_column[0].u_macro.mem

module tb_color;
  import klt_pkg::*;

  localparam int unsigned CLOCK_NS = 3;
  localparam int unsigned MAX_FRAMES = 16;
  localparam int unsigned MAX_INJ_BIT = 18;
  localparam int unsigned GAMMA_LANES = 2;
  localparam int unsigned GAMMA_FRAC_W = PIX_W - $clog2(GAMMA_ENTRIES);

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLOCK_NS / 2.0) clk = !clk;

  // Run settings
  int unsigned seed;
  int unsigned stall_percent;
  int unsigned backpressure_percent;
  int flush_frame;
  int reset_frame;
  string vectors;
  logic keep_table;
  longint unsigned cycle;
  int unsigned errors_seen;

  // Design under test
  color_cfg_t cfg;
  geom_cfg_t geom;
  inj_req_t inj;
  logic inj_done;
  klt_frame_if frame ();
  klt_tbl_if #(
      .LANES (GAMMA_LANES),
      .ADDR_W(8),
      .DATA_W(2 * GAMMA_W)
  ) tbl ();
  klt_pix_if #(.LANE_W(3 * PIX_W)) pix_in ();
  klt_pix_if #(.LANE_W(YUV_W)) y_out ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_out ();
  klt_fault_if fault ();

  klt_color u_color (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .tbl     (tbl),
      .in      (pix_in),
      .y_out   (y_out),
      .uv_out  (uv_out),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

  klt_tb_injection u_injection (
      .clk    (clk),
      .rst    (rst),
      .done   (inj_done),
      .request(inj)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3_000_000) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Vectors
  typedef struct {
    int unsigned             width;
    int unsigned             height;
    logic                    gamma_enable;
    logic                    full_range;
    logic [15:0]             ccm[9];
    logic [14:0]             offset[3];
    logic [11:0]             lut[1024];
    logic [1:0][3*PIX_W-1:0] pairs[$];
    logic [1:0][YUV_W-1:0]   luma[$];
    logic [1:0][YUV_W-1:0]   chroma[$];
  } frame_t;

  frame_t frames[$];

  task automatic load_vectors();
    int handle;
    string kind;
    frame_t current;
    logic have_frame;
    have_frame = 1'b0;
    handle = $fopen(vectors, "r");
    if (handle == 0) $fatal(1, "cannot open %s", vectors);
    while ($fscanf(
        handle, "%s", kind
    ) == 1) begin
      case (kind)
        "F": begin
          int unsigned gamma_value;
          int unsigned range_value;
          if (have_frame) frames.push_back(current);
          // Clear field by field, because Verilator cannot take a default pattern with queues
          current.width = 0;
          current.height = 0;
          current.gamma_enable = 1'b0;
          current.full_range = 1'b0;
          current.ccm = '{default: '0};
          current.offset = '{default: '0};
          current.lut = '{default: '0};
          current.pairs = {};
          current.luma = {};
          current.chroma = {};
          void'($fscanf(
              handle, "%d %d %d %d", current.width, current.height, gamma_value, range_value
          ));
          current.gamma_enable = gamma_value[0];
          current.full_range = range_value[0];
          have_frame = 1'b1;
        end
        "C": begin
          for (int index = 0; index < 9; index++) void'($fscanf(handle, "%h", current.ccm[index]));
          for (int index = 0; index < 3; index++)
          void'($fscanf(handle, "%h", current.offset[index]));
        end
        "L": begin
          for (int index = 0; index < 1024; index++)
          void'($fscanf(handle, "%h", current.lut[index]));
        end
        "P": begin
          logic [PIX_W-1:0] value[6];
          for (int index = 0; index < 6; index++) void'($fscanf(handle, "%h", value[index]));
          current.pairs.push_back({value[5], value[4], value[3], value[2], value[1], value[0]});
        end
        "Y": begin
          logic [YUV_W-1:0] value[2];
          void'($fscanf(handle, "%h %h", value[0], value[1]));
          current.luma.push_back({value[1], value[0]});
        end
        "U": begin
          logic [YUV_W-1:0] value[2];
          void'($fscanf(handle, "%h %h", value[0], value[1]));
          current.chroma.push_back({value[1], value[0]});
        end
        default: $fatal(1, "bad vector line kind %s", kind);
      endcase
    end
    if (have_frame) frames.push_back(current);
    $fclose(handle);
    $display("loaded %0d frames from %s", frames.size(), vectors);
  endtask

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Host word of the table
  function automatic logic [2*GAMMA_W-1:0] table_word(input frame_t info, input int word);
    return {info.lut[2*word+1], info.lut[2*word]};
  endfunction

  // Copy a table in ascending order, two words a transfer, as the register
  // block does, arming an injection just before the transfer of word
  // inject_word when asked
  task automatic copy_table(input frame_t info, input int inject_word = -1, input int bit_index = 0,
                            input bit double_flip = 1'b0);
    @(negedge clk);
    tbl.table_ready = 1'b0;
    for (int pair = 0; pair < GAMMA_WORDS / GAMMA_LANES; pair++) begin
      if (inject_word >= 0 && pair == inject_word / GAMMA_LANES) begin
        u_injection.arm(INJ_GAM_ACTIVE, bit_index, double_flip);
      end
      tbl.valid = 1'b1;
      tbl.we = 1'b1;
      tbl.addr = 8'(pair);
      for (int lane = 0; lane < GAMMA_LANES; lane++) begin
        tbl.wdata[lane] = table_word(info, GAMMA_LANES * pair + lane);
      end
      do @(posedge clk); while (!tbl.ready);
      @(negedge clk);
    end
    tbl.valid = 1'b0;
    tbl.we = 1'b0;

    // Read back two pairs and check the two-cycle latency
    for (int probe = 0; probe < 2; probe++) begin
      int pair;
      pair = (probe == 0) ? 0 : $urandom_range(GAMMA_WORDS / GAMMA_LANES - 1);
      if (inject_word >= 0 && pair == inject_word / GAMMA_LANES) begin
        pair = (pair + 1) % (GAMMA_WORDS / GAMMA_LANES);
      end
      tbl.valid = 1'b1;
      tbl.addr  = 8'(pair);
      do @(posedge clk); while (!tbl.ready);
      @(negedge clk);
      tbl.valid = 1'b0;
      if (tbl.rvalid) begin
        $error("table read data one cycle early");
        errors_seen++;
      end
      @(negedge clk);
      for (int lane = 0; lane < GAMMA_LANES; lane++) begin
        if (!tbl.rvalid || tbl.rdata[lane] !== table_word(
                info, GAMMA_LANES * pair + lane
            ) || tbl.rerror[lane]) begin
          $error("table word %0d read back %h valid %b", GAMMA_LANES * pair + lane,
                 tbl.rdata[lane], tbl.rvalid);
          errors_seen++;
        end
      end
    end
    tbl.table_ready = 1'b1;
  endtask

  task automatic apply_cfg(input frame_t info);
    for (int index = 0; index < 9; index++) cfg.ccm[index] = info.ccm[index];
    for (int index = 0; index < 3; index++) cfg.offset[index] = info.offset[index];
    cfg.gamma_enable = info.gamma_enable;
    cfg.full_range = info.full_range;
    geom.width = WIDTH_W'(info.width);
    geom.height = HEIGHT_W'(info.height);
    geom.bayer = BAYER_RGGB;
  endtask

  // Output checkers
  logic [1:0][YUV_W-1:0] luma_expected[$];
  logic [1:0][YUV_W-1:0] chroma_expected[$];
  int unsigned luma_seen;
  int unsigned chroma_seen;
  int unsigned pairs_per_row;
  logic checking;
  logic ignoring;

  always @(posedge clk) begin
    if (!rst && y_out.valid && y_out.ready && !ignoring) begin
      if (!checking) begin
        $error("luma output while no frame is expected");
        errors_seen++;
      end else if (luma_expected.size() == 0) begin
        $error("extra luma beat");
        errors_seen++;
      end else begin
        logic [1:0][YUV_W-1:0] want;
        want = luma_expected.pop_front();
        if (y_out.data !== want || y_out.sof !== (luma_seen == 0)
            || y_out.eol !== ((luma_seen % pairs_per_row) == pairs_per_row - 1)) begin
          if (errors_seen < 10) begin
            $error("luma beat %0d: %h sof %b eol %b, expected %h", luma_seen, y_out.data,
                   y_out.sof, y_out.eol, want);
          end
          errors_seen++;
        end
        luma_seen++;
      end
    end
    if (!rst && uv_out.valid && uv_out.ready && !ignoring) begin
      if (!checking || chroma_expected.size() == 0) begin
        $error("extra chroma beat");
        errors_seen++;
      end else begin
        logic [1:0][YUV_W-1:0] want;
        want = chroma_expected.pop_front();
        if (uv_out.data !== want || uv_out.sof !== (chroma_seen == 0)
            || uv_out.eol !== ((chroma_seen % pairs_per_row) == pairs_per_row - 1)) begin
          if (errors_seen < 10) begin
            $error("chroma beat %0d: %h sof %b eol %b, expected %h", chroma_seen, uv_out.data,
                   uv_out.sof, uv_out.eol, want);
          end
          errors_seen++;
        end
        chroma_seen++;
      end
    end
  end

  // Count reported errors
  int unsigned corrected_total;
  int unsigned config_faults;
  int unsigned data_faults;

  always @(posedge clk) begin
    if (!rst) begin
      corrected_total += fault.corrected;
      if (fault.fault[FLT_ECC_CONFIG]) config_faults++;
      if (fault.fault[FLT_ECC_DATA]) data_faults++;
    end
  end

  // Pick a gamma word of lane 0, other than 0, that the R value of pixel 0
  // reads from its even bank in a frame with the unit matrix
  function automatic int even_word_read(input frame_t info);
    int candidates[$];
    for (int index = 0; index < info.pairs.size(); index++) begin
      int unsigned entry;
      entry = int'(info.pairs[index][0][PIX_W-1:0]) >> GAMMA_FRAC_W;
      if (entry % (2 * GAMMA_LANES) == 0 && entry != 0) candidates.push_back(entry / 2);
    end
    if (candidates.size() == 0) $fatal(1, "no even gamma word read by the frame");
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // Read one table word back with its neighbour and check the error flags
  task automatic read_word(input frame_t info, input int word, input bit broken);
    int lane;
    lane = word % GAMMA_LANES;
    @(negedge clk);
    tbl.valid = 1'b1;
    tbl.we = 1'b0;
    tbl.addr = 8'(word / GAMMA_LANES);
    do @(posedge clk); while (!tbl.ready);
    @(negedge clk);
    tbl.valid = 1'b0;
    @(negedge clk);
    if (!tbl.rvalid || tbl.rerror !== GAMMA_LANES'(broken) << lane ||
        (!broken && tbl.rdata[lane] !== table_word(
            info, word
        ))) begin
      $error("table word %0d read back %h valid %b error %b", word, tbl.rdata[lane], tbl.rvalid,
             tbl.rerror);
      errors_seen++;
    end
  endtask

  // Stream a frame and arm an injection after a random number of pairs
  task automatic stream_armed(input frame_t info, input inj_target_e target, input int bit_index,
                              input bit double_flip);
    int after;
    after = $urandom_range(info.pairs.size() / 2);
    fork
      stream(info, -1);
      begin
        repeat (after) @(posedge clk iff (pix_in.valid && pix_in.ready));
        @(negedge clk);
        u_injection.arm(target, bit_index, double_flip);
      end
    join
  endtask

  // Flips armed through the request port into the gamma copies and the chroma row
  task automatic run_requests();
    frame_t info;
    int frame_number;
    int word;
    int bit_index;
    frame_number = 0;
    info = frames[frame_number];
    if (!info.gamma_enable) $fatal(1, "frame %0d does not use the gamma table", frame_number);

    // A request for another store is ignored
    u_injection.restart();
    corrected_total = 0;
    u_injection.arm(INJ_FRONTEND_ROW, 3, 1'b1);
    run_frame(frame_number);
    u_injection.check("request for another store", 0);
    if (corrected_total != 0) begin
      $error("request for another store: %0d corrected", corrected_total);
      errors_seen++;
    end
    u_injection.disarm();

    // A single flip in the gamma table is corrected at every read
    word = even_word_read(info);
    bit_index = $urandom_range(MAX_INJ_BIT);
    u_injection.restart();
    copy_table(info, word, bit_index, 1'b0);
    u_injection.check("gamma single flip", 1);
    read_word(info, word, 1'b0);
    corrected_total = 0;
    config_faults = 0;
    keep_table = 1'b1;
    run_frame(frame_number);
    keep_table = 1'b0;
    $display("[%0d] single flip of bit %0d in gamma word %0d: %0d corrected, %0d faults", cycle,
             bit_index, word, corrected_total, config_faults);
    if (corrected_total == 0 || config_faults != 0) begin
      $error("requested gamma single flip not corrected quietly");
      errors_seen++;
    end

    // A double flip in the gamma table raises the configuration fault
    word = even_word_read(info);
    bit_index = $urandom_range(MAX_INJ_BIT);
    u_injection.restart();
    copy_table(info, word, bit_index, 1'b1);
    u_injection.check("gamma double flip", 1);
    read_word(info, word, 1'b1);
    config_faults = 0;
    keep_table = 1'b1;
    ignoring = 1'b1;
    apply_cfg(info);
    stream(info, -1);
    repeat (40) @(posedge clk);
    ignoring   = 1'b0;
    keep_table = 1'b0;
    $display("[%0d] double flip of bit %0d in gamma word %0d: %0d ECC_CONFIG pulses", cycle,
             bit_index, word, config_faults);
    if (config_faults == 0) begin
      $error("requested gamma double flip raised no fault");
      errors_seen++;
    end
    frame.flush = 1'b1;
    @(negedge clk);
    frame.flush = 1'b0;
    run_frame(frame_number);

    // A single flip in the chroma row is corrected
    bit_index = $urandom_range(MAX_INJ_BIT);
    u_injection.restart();
    copy_table(info);
    apply_cfg(info);
    corrected_total = 0;
    luma_expected = info.luma;
    chroma_expected = info.chroma;
    luma_seen = 0;
    chroma_seen = 0;
    pairs_per_row = info.width / 2;
    checking = 1'b1;
    stream_armed(info, INJ_CHROMA_ROW, bit_index, 1'b0);
    while (luma_expected.size() != 0 || chroma_expected.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    checking = 1'b0;
    u_injection.check("chroma single flip", 1);
    $display("[%0d] single flip of bit %0d in the chroma row: %0d corrected, %0d faults", cycle,
             bit_index, corrected_total, data_faults);
    if (corrected_total == 0 || data_faults != 0) begin
      $error("requested chroma single flip not corrected quietly");
      errors_seen++;
    end

    // A double flip in the chroma row raises the data fault
    bit_index = $urandom_range(MAX_INJ_BIT);
    u_injection.restart();
    ignoring = 1'b1;
    luma_expected = {};
    chroma_expected = {};
    stream_armed(info, INJ_CHROMA_ROW, bit_index, 1'b1);
    repeat (40) @(posedge clk);
    ignoring = 1'b0;
    u_injection.check("chroma double flip", 1);
    $display("[%0d] double flip of bit %0d in the chroma row: %0d ECC_DATA pulses", cycle,
             bit_index, data_faults);
    if (data_faults == 0) begin
      $error("requested chroma double flip raised no fault");
      errors_seen++;
    end
    frame.flush = 1'b1;
    @(negedge clk);
    frame.flush = 1'b0;
    data_faults = 0;
    run_frame(frame_number);
  endtask

  // Flip bits of the gamma words of copy 0 behind the RAM wrapper. Each bank
  // is split by word parity into two halves of 256 words, one macro each.
  task automatic flip_gamma(input int unsigned flips, input int unsigned words);
    for (int unsigned word = 0; word < words; word++) begin
      int unsigned first;
      int unsigned address;
      first   = $urandom_range(31);
      address = word / 2;
      if (word % 2 == 0) begin
        `GAMMA_TILE(u_even, 0) [address][first] ^= 1'b1;
        `GAMMA_TILE(u_odd, 0) [address][first] ^= 1'b1;
        if (flips == 2) `GAMMA_TILE(u_even, 0) [address][(first+1)%32] ^= 1'b1;
      end else begin
        `GAMMA_TILE(u_even, 1) [address][first] ^= 1'b1;
        `GAMMA_TILE(u_odd, 1) [address][first] ^= 1'b1;
        if (flips == 2) `GAMMA_TILE(u_even, 1) [address][(first+1)%32] ^= 1'b1;
      end
    end
  endtask

  task automatic run_injection();
    int unsigned frame_number;
    frame_number = 1;
    copy_table(frames[frame_number]);
    flip_gamma(1, GAMMA_WORDS);
    corrected_total = 0;
    config_faults = 0;
    keep_table = 1'b1;
    run_frame(frame_number);
    keep_table = 1'b0;
    $display("[%0d] single flips in every gamma word: %0d corrected, %0d faults", cycle,
             corrected_total, config_faults);
    if (corrected_total == 0 || config_faults != 0) begin
      $error("single-bit flips not corrected quietly");
      errors_seen++;
    end

    // A double flip in every even word of one copy must raise the fault
    copy_table(frames[frame_number]);
    flip_gamma(2, GAMMA_WORDS);
    config_faults = 0;
    keep_table = 1'b1;
    ignoring = 1'b1;
    luma_expected = {};
    chroma_expected = {};
    stream(frames[frame_number], -1);
    repeat (40) @(posedge clk);
    ignoring   = 1'b0;
    keep_table = 1'b0;
    $display("[%0d] double flips: %0d ECC_CONFIG pulses", cycle, config_faults);
    if (config_faults == 0) begin
      $error("double-bit flips raised no fault");
      errors_seen++;
    end
    frame.flush = 1'b1;
    @(negedge clk);
    frame.flush = 1'b0;
    run_frame(frame_number);
  endtask

  // Random backpressure on both outputs
  always @(negedge clk) begin
    y_out.ready  = !chance(backpressure_percent);
    uv_out.ready = !chance(backpressure_percent);
  end

  // Stream a frame, stopping after a number of pairs when asked
  task automatic stream(input frame_t info, input int stop_after);
    for (int index = 0; index < info.pairs.size(); index++) begin
      if (index == stop_after) return;
      while (chance(stall_percent)) @(negedge clk);
      pix_in.valid = 1'b1;
      pix_in.sof   = (index == 0);
      pix_in.eol   = ((index % (info.width / 2)) == info.width / 2 - 1);
      pix_in.data  = info.pairs[index];
      do @(posedge clk); while (!pix_in.ready);
      @(negedge clk);
      pix_in.valid = 1'b0;
    end
  endtask

  task automatic run_frame(input int number);
    frame_t info;
    info = frames[number];
    if (!keep_table) copy_table(info);
    apply_cfg(info);
    luma_expected = info.luma;
    chroma_expected = info.chroma;
    luma_seen = 0;
    chroma_seen = 0;
    pairs_per_row = info.width / 2;
    checking = 1'b1;
    stream(info, -1);
    while (luma_expected.size() != 0 || chroma_expected.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    if (!frame.idle) begin
      $error("frame %0d: unit not idle after the last pair", number);
      errors_seen++;
    end
    if (luma_seen != info.pairs.size() || chroma_seen != info.pairs.size() / 2) begin
      $error("frame %0d: %0d luma and %0d chroma beats", number, luma_seen, chroma_seen);
      errors_seen++;
    end
    checking = 1'b0;
    $display("[%0d] frame %0d: %0dx%0d gamma %0d full %0d, %0d luma and %0d chroma beats checked",
             cycle, number, info.width, info.height, info.gamma_enable, info.full_range, luma_seen,
             chroma_seen);
  endtask

  // Part of a frame, then a flush or a reset
  task automatic cut_frame(input int number, input logic by_reset);
    frame_t info;
    info = frames[number];
    copy_table(info);
    apply_cfg(info);
    checking = 1'b0;
    ignoring = 1'b1;
    luma_expected = {};
    chroma_expected = {};
    stream(info, info.pairs.size() / 2 + 3);
    if (by_reset) begin
      @(negedge clk);
      rst = 1'b1;
      repeat (3) @(negedge clk);
      ignoring = 1'b0;
      checking = 1'b1;
      luma_expected = info.luma;
      chroma_expected = info.chroma;
      luma_seen = 0;
      chroma_seen = 0;
      pairs_per_row = info.width / 2;
      // Present the first pair in the first cycle after reset
      pix_in.valid = 1'b1;
      pix_in.sof = 1'b1;
      pix_in.eol = 1'b0;
      pix_in.data = info.pairs[0];
      rst = 1'b0;
      do @(posedge clk); while (!pix_in.ready);
      @(negedge clk);
      pix_in.valid = 1'b0;
      $display("[%0d] reset in frame %0d, first pair taken after reset", cycle, number);
      for (int index = 1; index < info.pairs.size(); index++) begin
        while (chance(stall_percent)) @(negedge clk);
        pix_in.valid = 1'b1;
        pix_in.sof   = 1'b0;
        pix_in.eol   = ((index % (info.width / 2)) == info.width / 2 - 1);
        pix_in.data  = info.pairs[index];
        do @(posedge clk); while (!pix_in.ready);
        @(negedge clk);
        pix_in.valid = 1'b0;
      end
      while (luma_expected.size() != 0 || chroma_expected.size() != 0) @(posedge clk);
      checking = 1'b0;
      $display("[%0d] frame %0d after reset matches", cycle, number);
    end else begin
      @(negedge clk);
      frame.flush = 1'b1;
      @(negedge clk);
      frame.flush = 1'b0;
      ignoring = 1'b0;
      repeat (2) @(negedge clk);
      if (!frame.idle) begin
        $error("unit not idle after flush");
        errors_seen++;
      end
      $display("[%0d] flush in frame %0d", cycle, number);
      run_frame(number);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/color/frames.txt";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("backpressure=%d", backpressure_percent)) backpressure_percent = 0;
    if (!$value$plusargs("flush_frame=%d", flush_frame)) flush_frame = -1;
    if (!$value$plusargs("reset_frame=%d", reset_frame)) reset_frame = -1;
    $display("tb_color: seed %0d stall %0d%% backpressure %0d%%", seed, stall_percent,
             backpressure_percent);
    cycle = 0;
    errors_seen = 0;
    checking = 1'b0;
    ignoring = 1'b0;
    keep_table = 1'b0;
    corrected_total = 0;
    config_faults = 0;
    data_faults = 0;
    cfg = '0;
    geom = '0;
    u_injection.clear();
    frame.flush = 1'b0;
    tbl.valid = 1'b0;
    tbl.we = 1'b0;
    tbl.addr = '0;
    tbl.wdata = '0;
    tbl.table_ready = 1'b0;
    pix_in.valid = 1'b0;
    pix_in.sof = 1'b0;
    pix_in.eol = 1'b0;
    pix_in.data = '0;
    load_vectors();

    repeat (4) @(negedge clk);
    rst = 1'b0;

    for (int number = 0; number < frames.size(); number++) begin
      if (number == flush_frame) cut_frame(number, 1'b0);
      else if (number == reset_frame) cut_frame(number, 1'b1);
      else run_frame(number);
    end

    if ($test$plusargs("inject")) run_injection();
    if ($test$plusargs("request")) run_requests();

    errors_seen += u_injection.errors;
    if (errors_seen != 0) $fatal(1, "%0d checks failed", errors_seen);
    if (data_faults != 0) $fatal(1, "%0d row buffer faults without injection", data_faults);
    $display("%0d frames, %0d cycles", frames.size(), cycle);
    $display("PASS");
    $finish;
  end

endmodule
