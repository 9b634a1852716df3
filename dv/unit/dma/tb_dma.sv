// DMA unit testbench

// Y FIFO RAM row, by the path of the RAM wrapper's macro
`define Y_TILE u_dma.u_y.g_half[0].u_data.g_pair.u_pair.u_ram.g_macros.g_row[0]

module tb_dma;
  import klt_pkg::*;

  localparam int unsigned CLOCK_NS = 3;
  localparam int unsigned META_BASE = 32'h0080_0000;
  localparam int unsigned BLOCK_BYTES = 4096;
  localparam int unsigned HALF_CODE_W = AXI_DATA_W / 2 + RAM_CHECK_W;

  // Base sets that a frame does not write are placed here, and no burst may land here
  localparam longint unsigned UNUSED_SET_LOW = 64'h5_0000_0000;
  localparam longint unsigned UNUSED_SET_HIGH = 64'h7_0000_0000;

  // Both base sets of the alternation runs
  localparam longint unsigned Y_SET0 = 64'h1_4000_0000;
  localparam longint unsigned Y_SET1 = 64'h1_8000_0000;
  localparam longint unsigned UV_SET0 = 64'h2_4000_0000;
  localparam longint unsigned UV_SET1 = 64'h2_8000_0000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #(CLOCK_NS / 2.0) clk = !clk;

  // Run settings
  string mode;
  int unsigned seed;
  int unsigned watchdog_limit;
  int unsigned drop_percent;
  int unsigned aw_drop_percent;
  int unsigned latency_max;
  int unsigned latency_min;
  int unsigned gap_percent;
  int unsigned stats_percent;
  int unsigned fix_percent;
  logic [15:0] resp_limit;
  logic bus_stalled;
  longint unsigned cycle;
  int unsigned errors_seen;

  // Design under test
  cfg_t cfg;
  klt_frame_if frame ();
  klt_desc_if desc ();
  klt_pix_if #(.LANE_W(YUV_W)) y_in ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_in ();
  klt_stats_if stats ();
  klt_fault_if fault ();
  klt_tnr_if tnr ();

  logic     [  AXI_ID_W-1:0] awid;
  logic     [AXI_ADDR_W-1:0] awaddr;
  logic     [           7:0] awlen;
  logic     [           2:0] awsize;
  logic     [           1:0] awburst;
  logic     [           3:0] awcache;
  logic     [           2:0] awprot;
  logic                      awvalid;
  logic                      awready;
  logic     [AXI_DATA_W-1:0] wdata;
  logic     [          15:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic     [           1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  inj_req_t                  inj;
  logic                      inj_done;

  klt_dma u_dma (
      .clk          (clk),
      .rst          (rst),
      .geom         (cfg.geom),
      .cfg          (cfg.dma),
      .frame        (frame),
      .desc         (desc),
      .tnr          (tnr),
      .y_in         (y_in),
      .uv_in        (uv_in),
      .stats        (stats),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    ('0),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  assign frame.flush = 1'b0;
  assign tnr.start = 1'b0;
  assign tnr.use_ref = 1'b0;
  assign tnr.y_base = '0;
  assign tnr.uv_base = '0;
  assign tnr.ref_done = 1'b0;
  assign tnr.ref_fail = 1'b0;
  assign tnr.read_error = 1'b0;

  // Cycle counter and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // Memory model
  // Each burst carries the frame, plane and row that it writes, found from
  // the frames held (frame -1 for statistics and records)
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     index;
    int              frame;
    int              plane;
    int              row;
  } aw_t;

  typedef struct {
    longint unsigned time_due;
    logic [1:0]      resp;
    int              frame;
    int              plane;
    int              row;
    int unsigned     bytes;
  } b_t;

  typedef struct {
    longint unsigned stamp;
    logic [1:0]      resp;
    int              frame;
    int              plane;
    int              row;
    int unsigned     bytes;
  } answer_t;

  answer_t answers[$];

  logic [7:0] memory[longint unsigned];
  aw_t aw_queue[$];
  logic [AXI_DATA_W-1:0] w_data_queue[$];
  logic w_last_queue[$];
  b_t b_queue[$];
  int unsigned beat_in_burst;
  int unsigned aw_count;
  longint unsigned last_due;
  logic hold_b;

  // Error injection: the burst with this AW index, or the burst that ends at
  // this address, gets this response
  int error_index;
  longint unsigned error_end;
  logic [1:0] error_resp;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      awready <= 1'b0;
      wready  <= 1'b0;
    end else begin
      awready <= !chance(aw_drop_percent) && !bus_stalled;
      wready  <= !chance(drop_percent) && !bus_stalled;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      aw_queue.delete();
      b_queue.delete();
      w_data_queue.delete();
      w_last_queue.delete();
      beat_in_burst = 0;
      bvalid <= 1'b0;
    end else begin
      // Address channel
      if (awvalid && awready) begin
        aw_t entry;
        entry.addr  = awaddr;
        entry.len   = awlen;
        entry.index = aw_count;
        locate_burst(awaddr, 16 * (int'(awlen) + 1), entry.frame, entry.plane, entry.row);
        aw_queue.push_back(entry);
        aw_count++;
      end

      // Data channel, where W may run ahead of its address
      if (wvalid && wready) begin
        w_data_queue.push_back(wdata);
        w_last_queue.push_back(wlast);
      end
      while (aw_queue.size() != 0 && w_data_queue.size() != 0) begin
        aw_t head;
        logic [AXI_DATA_W-1:0] beat;
        logic last;
        head = aw_queue[0];
        beat = w_data_queue.pop_front();
        last = w_last_queue.pop_front();
        if (head.addr >= UNUSED_SET_LOW && head.addr < UNUSED_SET_HIGH) begin
          $error("burst written at %h, in a base set that no frame writes", head.addr);
          errors_seen++;
        end
        for (int byte_index = 0; byte_index < 16; byte_index++) begin
          memory[head.addr+16*beat_in_burst+byte_index] = beat[8*byte_index+:8];
        end
        if (last != (beat_in_burst == head.len)) begin
          $error("WLAST at beat %0d of a %0d-beat burst", beat_in_burst, head.len + 1);
        end
        if (beat_in_burst == head.len) begin
          b_t response;
          longint unsigned due;
          due = cycle + $urandom_range(latency_max, latency_min);
          if (due <= last_due) due = last_due + 1;
          last_due = due;
          response.time_due = due;
          response.resp = (int'(head.index) == error_index
                           || head.addr + 16 * (head.len + 1) == error_end) ? error_resp : 2'b00;
          response.frame = head.frame;
          response.plane = head.plane;
          response.row = head.row;
          response.bytes = 16 * (head.len + 1);
          b_queue.push_back(response);
          void'(aw_queue.pop_front());
          beat_in_burst = 0;
        end else begin
          beat_in_burst++;
        end
      end

      // Response channel
      if (bvalid && bready) begin
        answer_t answer;
        answer.stamp = cycle;
        answer.resp  = b_queue[0].resp;
        answer.frame = b_queue[0].frame;
        answer.plane = b_queue[0].plane;
        answer.row   = b_queue[0].row;
        answer.bytes = b_queue[0].bytes;
        if (answer.frame >= 0) answers.push_back(answer);
        void'(b_queue.pop_front());
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && b_queue.size() != 0 && !hold_b
          && (b_queue[0].time_due <= cycle)) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
      end
    end
  end

  // Frames as granted
  typedef struct {
    int unsigned     number;
    int unsigned     width;
    int unsigned     height;
    format_e         format;
    longint unsigned y_base;
    longint unsigned uv_base;
    int unsigned     y_stride;
    int unsigned     uv_stride;
    logic            stats;
    longint unsigned stats_base;
    logic            test;
    logic            second;
    logic [31:0]     expect_y;
    logic [31:0]     expect_uv;
    logic [31:0]     expect_stats;
    int              error_word;
    logic            alternate;
    longint unsigned other_y_base;
    longint unsigned other_uv_base;
    logic            ref_used;
    logic            ref_failed;
    logic            read_error;
  } frame_t;

  frame_t frames[int unsigned];
  logic stats_expected[int unsigned];

  // Record additions from the readout and the FIFOs, and the faults pushed with each status
  int unsigned readout_fixed[int unsigned];
  int unsigned fifo_fixed[int unsigned];
  logic record_broken[int unsigned];
  logic [FAULT_W-1:0] pushed_faults[int unsigned];

  // Statistics source: banks in frame order, each presented until released
  typedef struct {
    int unsigned     number;
    longint unsigned ready_cycle;
    int              error_word;
  } bank_t;

  bank_t bank_queue[$];
  logic [AXI_DATA_W-1:0] bank_words[int unsigned][$];
  logic [1:0] bank_fixes[int unsigned][$];
  int unsigned bank_reads[int unsigned];
  int unsigned bank_released[int unsigned];
  logic bank_parity;
  logic read_stage1;
  logic [8:0] read_addr1;
  int unsigned release_hold;
  int unsigned stats_model_errors;

  function automatic logic [AXI_DATA_W-1:0] random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Make the bank of a frame whose status will not be aborted
  task automatic provide_bank(input int unsigned number);
    bank_t entry;
    if (!bank_words.exists(number)) begin
      for (int word = 0; word < STATS_WORDS; word++) begin
        bank_words[number].push_back(random_word());
      end
    end
    if (!bank_fixes.exists(number)) begin
      for (int word = 0; word < STATS_WORDS; word++) begin
        bank_fixes[number].push_back(chance(fix_percent) ? 2'($urandom_range(2, 1)) : 2'd0);
      end
    end
    readout_fixed[number] = 0;
    entry.number = number;
    entry.ready_cycle = cycle + $urandom_range(12);
    entry.error_word = frames.exists(number) ? frames[number].error_word : -1;
    bank_reads[number] = 0;
    bank_queue.push_back(entry);
    while (cycle < entry.ready_cycle) @(posedge clk);
  endtask

  assign stats.bank = bank_parity;

  always @(posedge clk) begin
    if (rst) begin
      read_stage1 <= 1'b0;
      stats.bank_valid <= 1'b0;
      bank_parity <= 1'b0;
      stats.rd_data <= 'x;
      stats.rd_error <= 1'b0;
      stats.rd_corrected <= '0;
      release_hold = 0;
    end else begin
      // Answer reads two cycles after rd_en
      read_stage1 <= stats.rd_en;
      read_addr1 <= stats.rd_addr;
      stats.rd_data <= 'x;
      stats.rd_error <= 1'b0;
      stats.rd_corrected <= '0;
      if (read_stage1) begin
        if (bank_queue.size() == 0) begin
          $error("statistics data owed with no bank");
          stats_model_errors++;
        end else begin
          stats.rd_data <= bank_words[bank_queue[0].number][read_addr1];
          stats.rd_error <= (int'(read_addr1) == bank_queue[0].error_word);
          stats.rd_corrected <= bank_fixes[bank_queue[0].number][read_addr1];
          readout_fixed[bank_queue[0].number] += bank_fixes[bank_queue[0].number][read_addr1];
        end
      end
      if (stats.rd_en) begin
        if (!stats.bank_valid || release_hold != 0) begin
          $error("statistics read without a bank");
          stats_model_errors++;
        end else begin
          if (int'(stats.rd_addr) != bank_reads[bank_queue[0].number]) begin
            $error("bank of frame %0d: word %0d read, expected %0d", bank_queue[0].number,
                   stats.rd_addr, bank_reads[bank_queue[0].number]);
            stats_model_errors++;
          end
          bank_reads[bank_queue[0].number]++;
        end
      end

      // End bank_valid in the next cycle or one later
      if (stats.release_bank) begin
        if (!stats.bank_valid || release_hold != 0) begin
          $error("statistics bank released while none is presented");
          stats_model_errors++;
        end else begin
          bank_released[bank_queue[0].number] = bank_reads[bank_queue[0].number];
          if ($urandom_range(1) == 0) begin
            void'(bank_queue.pop_front());
            bank_parity <= !bank_parity;
          end else begin
            release_hold = 1;
          end
        end
      end else if (release_hold != 0) begin
        release_hold = 0;
        void'(bank_queue.pop_front());
        bank_parity <= !bank_parity;
      end
      stats.bank_valid <= (bank_queue.size() != 0) && (bank_queue[0].ready_cycle <= cycle + 1);
    end
  end

  // Sequencer side
  logic [TAG_W-1:0] abort_request[$];
  int unsigned records_done;
  logic done_aborted[int unsigned];
  logic bus_error_seen[int unsigned];
  int unsigned timeout_faults;
  int unsigned bus_faults;
  int unsigned data_faults;
  int unsigned test_faults;
  int unsigned test_faults_expected;
  int unsigned inj_done_count;
  int unsigned corrected_total;
  logic flipping;
  int unsigned flip_bits;

  // Flip bits in the words held by the Y FIFO, as an upset would. A RAM word
  // holds two entries of 72 bits across 64-bit macro columns, so bit 5 of the
  // second entry is bit 13 of column 1.
  always @(negedge clk) begin
    if (flipping && (cycle % 37 == 0)) begin
      for (int word = 0; word < 128; word++) begin
        `Y_TILE.g_column[0].u_macro.mem[word][5] ^= 1'b1;
        `Y_TILE.g_column[1].u_macro.mem[word][13] ^= 1'b1;
        if (flip_bits == 2) begin
          `Y_TILE.g_column[0].u_macro.mem[word][6] ^= 1'b1;
          `Y_TILE.g_column[1].u_macro.mem[word][14] ^= 1'b1;
        end
      end
      if (flip_bits == 2) flipping = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      if (desc.done) begin
        records_done++;
        done_aborted[desc.done_tag] = desc.done_aborted;
      end
      if (desc.bus_error) begin
        bus_error_seen[desc.error_tag] = 1'b1;
        abort_request.push_back(desc.error_tag);
      end
      if (fault.fault[FLT_BUS_TIMEOUT]) timeout_faults++;
      if (fault.fault[FLT_BUS_ERROR]) bus_faults++;
      if (fault.fault[FLT_ECC_DATA]) data_faults++;
      if (fault.fault[FLT_TEST_FRAME]) test_faults++;
      if (inj_done) inj_done_count++;
      corrected_total += fault.corrected;
    end
  end

  // Drop the injection request in the cycle after it was applied
  always @(posedge clk) begin
    if (inj_done) inj.arm <= 1'b0;
  end

  task automatic arm_injection(input inj_target_e target, input logic double_flip,
                               input int unsigned bit_index);
    @(negedge clk);
    inj.target      = target;
    inj.double_flip = double_flip;
    inj.bit_index   = INJ_BIT_W'(bit_index);
    inj.arm         = 1'b1;
  endtask

  logic abort_seen[int unsigned];

  task automatic send_abort(input logic [TAG_W-1:0] tag);
    abort_seen[tag] = 1'b1;
    @(negedge clk);
    desc.abort     = 1'b1;
    desc.abort_tag = tag;
    @(negedge clk);
    desc.abort = 1'b0;
  endtask

  // Forward bus errors as aborts, like the sequencer
  initial begin
    desc.abort = 1'b0;
    desc.abort_tag = '0;
    forever begin
      @(posedge clk);
      while (abort_request.size() != 0) begin
        send_abort(abort_request.pop_front());
      end
    end
  end

  // Frame bookkeeping
  logic [7:0] expected[longint unsigned];
  logic [7:0] frame_expected[int unsigned][longint unsigned];
  int unsigned current_frame;
  int unsigned frame_number;
  int unsigned beat_stall_run;
  int unsigned beat_stall_max;
  int unsigned fifo_max;
  int unsigned sample_salt;

  function automatic logic [31:0] crc32(input logic [7:0] data[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc ^= 32'(data[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  logic [7:0] y_bytes [int unsigned][$];
  logic [7:0] uv_bytes[int unsigned][$];

  // Sample of a frame at a place, known before the frame is streamed
  function automatic logic [9:0] sample_at(input int unsigned number, input int unsigned plane,
                                           input int unsigned row, input int unsigned column);
    logic [31:0] hash;
    hash = sample_salt ^ (number * 32'h9E37_79B1) ^ (plane * 32'h7FEB_352D)
        ^ (row * 32'h85EB_CA6B) ^ (column * 32'hC2B2_AE35);
    hash ^= hash >> 15;
    hash *= 32'h2C1B_3C6D;
    hash ^= hash >> 12;
    hash *= 32'h297A_2D39;
    hash ^= hash >> 15;
    return hash[9:0];
  endfunction

  // Name the plane rather than pass its queue, because Verilator takes no ref to an array element
  function automatic void put_sample(input format_e format, input longint unsigned addr,
                                     input logic [9:0] sample, input int unsigned number,
                                     input logic chroma_plane);
    logic [7:0] bytes[$];
    int unsigned rounded;
    if (format == FMT_P010) begin
      frame_expected[current_frame][addr]   = {sample[1:0], 6'b0};
      frame_expected[current_frame][addr+1] = sample[9:2];
      bytes.push_back({sample[1:0], 6'b0});
      bytes.push_back(sample[9:2]);
    end else begin
      rounded = (int'(sample) + 2) >> 2;
      if (rounded > 255) rounded = 255;
      frame_expected[current_frame][addr] = 8'(rounded);
      bytes.push_back(8'(rounded));
    end

    // Append to the plane's byte stream
    foreach (bytes[index]) begin
      if (chroma_plane) uv_bytes[number].push_back(bytes[index]);
      else y_bytes[number].push_back(bytes[index]);
    end
  endfunction

  // Work out the plane bytes of a frame and their CRCs
  function automatic void prepare_frame(input frame_t info);
    int unsigned sample_bytes;
    current_frame = info.number;
    sample_bytes = (info.format == FMT_P010) ? 2 : 1;
    y_bytes[info.number] = {};
    uv_bytes[info.number] = {};
    for (int unsigned row = 0; row < info.height; row++) begin
      for (int unsigned column = 0; column < info.width; column++) begin
        put_sample(info.format, info.y_base + row * info.y_stride + sample_bytes * column,
                   sample_at(info.number, 0, row, column), info.number, 1'b0);
      end
      if (row[0]) begin
        for (int unsigned column = 0; column < info.width; column++) begin
          put_sample(info.format, info.uv_base + (row / 2) * info.uv_stride + sample_bytes * column,
                     sample_at(info.number, 1, row, column), info.number, 1'b1);
        end
      end
    end
  endfunction

  // Bytes and CRC of a frame's statistics block
  function automatic logic [31:0] block_crc(input int unsigned number);
    logic [7:0] bytes[$];
    for (int word = 0; word < STATS_WORDS; word++) begin
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        bytes.push_back(bank_words[number][word][8*byte_index+:8]);
      end
    end
    return crc32(bytes);
  endfunction

  function automatic void expect_block(input int unsigned number);
    for (int word = 0; word < STATS_WORDS; word++) begin
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        frame_expected[number][frames[number].stats_base+16*word+byte_index] =
            bank_words[number][word][8*byte_index+:8];
      end
    end
  endfunction

  // Stream one frame like the colour unit, stopping at an abort of its tag.
  // The last uv_tail_held chroma beats are left for send_uv_tail.
  int unsigned uv_tail_held;

  task automatic send_uv_tail(input frame_t info, input int unsigned count);
    for (int unsigned pair = info.width / 2 - count; pair < info.width / 2; pair++) begin
      @(negedge clk);
      uv_in.valid = 1'b1;
      uv_in.sof = 1'b0;
      uv_in.eol = (pair == info.width / 2 - 1);
      uv_in.data = {
        sample_at(info.number, 1, info.height - 1, 2 * pair + 1),
        sample_at(info.number, 1, info.height - 1, 2 * pair)
      };
      do @(posedge clk); while (!uv_in.ready);
      @(negedge clk);
      uv_in.valid = 1'b0;
    end
  endtask

  task automatic stream_frame(input frame_t info, input int unsigned stop_row,
                              input logic full_rate);
    stream_rows(info, 0, stop_row, full_rate);
  endtask

  task automatic stream_rows(input frame_t info, input int unsigned first_row,
                             input int unsigned stop_row, input logic full_rate);
    logic [TAG_W-1:0] tag;
    tag = TAG_W'(info.number);
    for (int unsigned row = first_row; row < info.height; row++) begin
      if (row == stop_row) return;
      for (int unsigned pair = 0; pair < info.width / 2; pair++) begin
        logic y_pending;
        logic uv_pending;
        // The flush that comes with an abort ends the stream between beats
        if (bus_error_seen.exists(tag) || abort_seen.exists(tag)) return;
        if (!full_rate && chance(gap_percent)) begin
          repeat ($urandom_range(1, 4)) @(negedge clk);
        end
        y_in.valid = 1'b1;
        y_in.sof = (row == 0) && (pair == 0);
        y_in.eol = (pair == info.width / 2 - 1);
        y_in.data = {
          sample_at(info.number, 0, row, 2 * pair + 1), sample_at(info.number, 0, row, 2 * pair)
        };
        y_pending = 1'b1;
        uv_pending = row[0] && !(row == info.height - 1 && pair + uv_tail_held >= info.width / 2);
        if (uv_pending) begin
          uv_in.valid = 1'b1;
          uv_in.sof = (row == 1) && (pair == 0);
          uv_in.eol = (pair == info.width / 2 - 1);
          uv_in.data = {
            sample_at(info.number, 1, row, 2 * pair + 1), sample_at(info.number, 1, row, 2 * pair)
          };
        end
        while (y_pending || uv_pending) begin
          @(posedge clk);
          if (y_in.valid && y_in.ready) y_pending = 1'b0;
          if (uv_in.valid && uv_in.ready) uv_pending = 1'b0;
          if ((y_in.valid && !y_in.ready) || (uv_in.valid && !uv_in.ready)) begin
            beat_stall_run++;
            if (beat_stall_run > beat_stall_max) beat_stall_max = beat_stall_run;
          end else begin
            beat_stall_run = 0;
          end
          @(negedge clk);
          if (!y_pending) y_in.valid = 1'b0;
          if (!uv_pending) uv_in.valid = 1'b0;
        end
      end
    end
  endtask

  // Program both base sets so that the frame's own planes are the set it writes
  function automatic void set_bases(input frame_t info);
    logic second;
    second = info.alternate && info.number[0];
    cfg.dma.alternate = info.alternate;
    cfg.dma.y_base    = AXI_ADDR_W'(second ? info.other_y_base : info.y_base);
    cfg.dma.uv_base   = AXI_ADDR_W'(second ? info.other_uv_base : info.uv_base);
    cfg.dma.y_base2   = AXI_ADDR_W'(second ? info.y_base : info.other_y_base);
    cfg.dma.uv_base2  = AXI_ADDR_W'(second ? info.uv_base : info.other_uv_base);
  endfunction

  // Hand a descriptor to the DMA once the bank the frame will fill is free
  task automatic grant_frame(input frame_t info);
    frames[info.number] = info;
    abort_seen.delete(TAG_W'(info.number));
    if (!y_bytes.exists(info.number)) prepare_frame(info);
    while (bank_queue.size() >= 2) @(negedge clk);
    @(negedge clk);
    cfg.geom.width  = WIDTH_W'(info.width);
    cfg.geom.height = HEIGHT_W'(info.height);
    cfg.dma.format  = info.format;
    set_bases(info);
    cfg.dma.y_stride      = 16'(info.y_stride);
    cfg.dma.uv_stride     = 16'(info.uv_stride);
    cfg.dma.stats_enable  = info.stats;
    cfg.dma.stats_base    = AXI_ADDR_W'(info.stats_base);
    cfg.dma.exposures     = 2'(1 + info.number % 3);
    desc.desc_valid       = 1'b1;
    desc.desc_tag         = TAG_W'(info.number);
    desc.desc_frame       = info.number;
    desc.desc_test        = info.test;
    desc.desc_test_second = info.second;

    // Put the other expected set out of reach, so a frame checked against it fails
    if (info.second) begin
      cfg.dma.expect2_crc_y     = info.expect_y;
      cfg.dma.expect2_crc_uv    = info.expect_uv;
      cfg.dma.expect2_crc_stats = info.expect_stats;
      cfg.dma.expect_crc_y      = ~info.expect_y;
      cfg.dma.expect_crc_uv     = ~info.expect_uv;
      cfg.dma.expect_crc_stats  = ~info.expect_stats;
    end else begin
      cfg.dma.expect_crc_y      = info.expect_y;
      cfg.dma.expect_crc_uv     = info.expect_uv;
      cfg.dma.expect_crc_stats  = info.expect_stats;
      cfg.dma.expect2_crc_y     = ~info.expect_y;
      cfg.dma.expect2_crc_uv    = ~info.expect_uv;
      cfg.dma.expect2_crc_stats = ~info.expect_stats;
    end
    do @(posedge clk); while (!desc.desc_ready);
    @(negedge clk);
    desc.desc_valid = 1'b0;
    cfg.dma = 'x;
    cfg.dma.meta_base = AXI_ADDR_W'(META_BASE);
    cfg.dma.resp_limit = resp_limit;
  endtask

  // Grid in use as the safety manager reports it, {frame, valid}, frame 0 when not valid
  function automatic logic [TONE_GRID_FRAME_W:0] grid_of(input int unsigned number);
    return (number % 3 == 1) ? '0 : {TONE_GRID_FRAME_W'(number * 977 + 5), 1'b1};
  endfunction

  // Push the status, after the statistics bank when the frame was not aborted
  task automatic push_status(input int unsigned number, input logic aborted);
    logic [TONE_GRID_FRAME_W:0] grid;
    grid = grid_of(number);
    if (!aborted) provide_bank(number);
    @(negedge clk);
    desc.status_valid      = 1'b1;
    desc.status_tag        = TAG_W'(number);
    desc.status_corrected  = 32'(number * 3);
    desc.status_faults     = aborted ? FAULT_W'(1 << FLT_MALFORMED) : '0;
    pushed_faults[number]  = desc.status_faults;
    desc.status_aborted    = aborted;
    desc.status_grid_valid = grid[0];
    desc.status_grid_frame = grid[TONE_GRID_FRAME_W:1];
    desc.status_ref_used   = frames.exists(number) && frames[number].ref_used;
    desc.status_ref_failed = frames.exists(number) && frames[number].ref_failed;
    desc.status_read_error = frames.exists(number) && frames[number].read_error;
    do @(posedge clk); while (!desc.status_ready);
    @(negedge clk);
    desc.status_valid = 1'b0;
  endtask

  // Peak FIFO occupancy
  always @(posedge clk) begin
    if (!rst) begin
      if (u_dma.data_count[0] > fifo_max) fifo_max = u_dma.data_count[0];
      if (u_dma.data_count[1] > fifo_max) fifo_max = u_dma.data_count[1];
    end
  end

  // Answered-row model. For every frame and plane it counts the rows from
  // the top whose bytes have all been answered OKAY, up to the first row of
  // the plane with an error response. The DMA shows the frame of the
  // descriptor before the newest one, from the cycle of each take, and
  // counts a row two cycles after the response that completes it.
  logic rows_checked;
  logic held[int unsigned];
  int shown_frame;
  int last_taken;
  int unsigned row_bytes_answered[longint unsigned];
  int unsigned model_rows[int unsigned];
  int unsigned error_row[int unsigned];
  logic [31:0] plane_crc[int unsigned];
  int unsigned takes_seen;
  int unsigned takes_while_answering;
  int unsigned rows_compared;
  int unsigned crcs_compared;
  int unsigned error_holds;

  function automatic int unsigned rows_of(input frame_t info, input int plane);
    return (plane == 0) ? info.height : info.height / 2;
  endfunction

  function automatic int unsigned row_bytes_of(input frame_t info);
    return (info.format == FMT_P010) ? 2 * info.width : info.width;
  endfunction

  // Find the held frame, plane and row that a burst writes
  function automatic void locate_burst(input longint unsigned addr, input int unsigned bytes,
                                       output int frame, output int plane, output int row);
    frame = -1;
    plane = -1;
    row   = 0;
    foreach (held[number]) begin
      for (int index = 0; index < 2; index++) begin
        longint unsigned base;
        longint unsigned stride;
        longint unsigned offset;
        base   = (index == 0) ? frames[number].y_base : frames[number].uv_base;
        stride = (index == 0) ? frames[number].y_stride : frames[number].uv_stride;
        if (addr < base) continue;
        offset = addr - base;
        if (offset / stride >= rows_of(frames[number], index)) continue;
        if (offset % stride >= row_bytes_of(frames[number])) continue;
        if (rows_checked && frame >= 0) begin
          $error("burst at %h lies in frames %0d and %0d", addr, frame, number);
          errors_seen++;
        end
        if (rows_checked && offset % stride + bytes > row_bytes_of(frames[number])) begin
          $error("burst at %h of %0d bytes runs past the end of its row", addr, bytes);
          errors_seen++;
        end
        frame = int'(number);
        plane = index;
        row   = int'(offset / stride);
      end
    end
    if (rows_checked && frame < 0 && addr < 64'h3_0000_0000 && addr >= 64'h1_0000_0000) begin
      $error("burst at %h lies in the planes of no frame held", addr);
      errors_seen++;
    end
  endfunction

  // Key of one row of one plane of one frame
  function automatic longint unsigned row_key(input int unsigned key, input int unsigned row);
    return (longint'(key) << 16) | longint'(row);
  endfunction

  function automatic void apply_answer(input answer_t answer);
    int unsigned key;
    longint unsigned row_at;
    frame_t info;
    key    = 2 * answer.frame + answer.plane;
    row_at = row_key(key, answer.row);
    info   = frames[answer.frame];
    if (answer.resp[1]) begin
      if (!error_row.exists(key)) error_holds++;
      if (!error_row.exists(key) || answer.row < error_row[key]) error_row[key] = answer.row;
    end else begin
      if (!row_bytes_answered.exists(row_at)) row_bytes_answered[row_at] = 0;
      row_bytes_answered[row_at] += answer.bytes;
      if (row_bytes_answered[row_at] > row_bytes_of(info)) begin
        $error("frame %0d plane %0d row %0d: %0d bytes answered", answer.frame, answer.plane,
               answer.row, row_bytes_answered[row_at]);
        errors_seen++;
      end
    end
    if (!model_rows.exists(key)) model_rows[key] = 0;
    while (model_rows[key] < rows_of(
        info, answer.plane
    ) && !(error_row.exists(
        key
    ) && model_rows[key] >= error_row[key]) && row_bytes_answered.exists(
        row_key(key, model_rows[key])
    ) && row_bytes_answered[row_key(
        key, model_rows[key]
    )] == row_bytes_of(
        info
    )) begin
      model_rows[key]++;
    end
  endfunction

  function automatic int unsigned counted(input int frame, input int plane);
    if (frame < 0 || !model_rows.exists(2 * frame + plane)) return 0;
    return model_rows[2*frame+plane];
  endfunction

  function automatic logic [31:0] crc_of(input int frame, input int plane);
    int unsigned key;
    key = 2 * frame + plane;
    if (!plane_crc.exists(key)) begin
      if (plane == 0) plane_crc[key] = crc32(y_bytes[frame]);
      else plane_crc[key] = crc32(uv_bytes[frame]);
    end
    return plane_crc[key];
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      held.delete();
      answers.delete();
      row_bytes_answered.delete();
      model_rows.delete();
      error_row.delete();
      plane_crc.delete();
      shown_frame = -1;
      last_taken  = -1;
    end else begin
      logic [HEIGHT_W-1:0] expected_rows[2];
      logic [31:0] shown_crc[2];

      while (answers.size() != 0 && answers[0].stamp + 2 <= cycle) begin
        apply_answer(answers.pop_front());
      end

      // Retire the frame of each record answered, switch at each take
      if (desc.done) begin
        int retired;
        retired = -1;
        foreach (held[number]) begin
          if (TAG_W'(number) == desc.done_tag) retired = int'(number);
        end
        if (retired >= 0) held.delete(retired);
      end
      if (desc.desc_valid && desc.desc_ready) begin
        shown_frame = last_taken;
        last_taken = int'(desc.desc_frame);
        held[desc.desc_frame] = 1'b1;
        takes_seen++;
        if (shown_frame >= 0 && frames.exists(
                shown_frame
            ) && counted(
                shown_frame, 0
            ) < rows_of(
                frames[shown_frame], 0
            ) && !error_row.exists(
                2 * shown_frame
            )) begin
          takes_while_answering++;
        end
      end

      // Compare the counts, and the CRCs once a plane is counted in full
      if (rows_checked) begin
        for (int plane = 0; plane < 2; plane++) begin
          expected_rows[plane] = HEIGHT_W'(counted(shown_frame, plane));
        end
        rows_compared++;
        if (tnr.y_rows_ok !== expected_rows[0] || tnr.uv_rows_ok !== expected_rows[1]) begin
          $error("[%0d] frame %0d shown: rows %0d %0d answered, expected %0d %0d", cycle,
                 shown_frame, tnr.y_rows_ok, tnr.uv_rows_ok, expected_rows[0], expected_rows[1]);
          errors_seen++;
        end
        if (shown_frame >= 0 && frames.exists(shown_frame)) begin
          shown_crc[0] = tnr.crc_y;
          shown_crc[1] = tnr.crc_uv;
          for (int plane = 0; plane < 2; plane++) begin
            if (expected_rows[plane] == rows_of(frames[shown_frame], plane)) begin
              crcs_compared++;
              if (shown_crc[plane] !== crc_of(shown_frame, plane)) begin
                $error("[%0d] frame %0d plane %0d: kept CRC %h, expected %h", cycle, shown_frame,
                       plane, shown_crc[plane], crc_of(shown_frame, plane));
                errors_seen++;
              end
            end
          end
        end
      end
    end
  end

  // Check one frame's record and, if clean, its planes and statistics block
  task automatic check_frame(input int unsigned number, input logic expect_aborted,
                             input logic expect_bus);
    frame_t info;
    longint unsigned record_addr;
    logic [31:0] word[8];
    logic expect_stats;
    logic expect_fail;
    logic broken;
    logic [FAULT_W-1:0] faults;
    int unsigned corrections;
    logic [31:0] status;
    logic [31:0] stats_crc;
    info = frames[number];
    record_addr = META_BASE + 32 * (number % 16);
    for (int index = 0; index < 8; index++) begin
      for (int byte_index = 0; byte_index < 4; byte_index++) begin
        longint unsigned addr;
        addr = record_addr + 4 * index + byte_index;
        word[index][8*byte_index+:8] = memory.exists(addr) ? memory[addr] : 8'hxx;
      end
    end

    // Work out the expected status bits and fault flags
    broken = record_broken.exists(number) && record_broken[number];
    expect_stats = info.stats && !expect_aborted;
    stats_crc = expect_stats ? block_crc(number) : 32'b0;
    expect_fail = info.test &&
        (expect_aborted || crc32(y_bytes[number]) != info.expect_y || crc32(uv_bytes[number]) !=
         info.expect_uv || (info.stats && stats_crc != info.expect_stats));
    if (expect_fail && !expect_aborted) test_faults_expected++;
    faults = pushed_faults.exists(number) ? pushed_faults[number] : '0;
    if (expect_bus) faults[FLT_BUS_ERROR] = 1'b1;
    if (broken) faults[FLT_ECC_DATA] = 1'b1;
    corrections = number * 3;
    if (readout_fixed.exists(number)) corrections += readout_fixed[number];
    if (fifo_fixed.exists(number)) corrections += fifo_fixed[number];

    if (word[0] !== number) begin
      $error("frame %0d: record frame count %h", number, word[0]);
      errors_seen++;
    end
    status = {
      grid_of(number),
      expect_fail,
      info.test,
      expect_stats,
      broken,
      faults[FLT_MALFORMED],
      expect_bus || info.read_error,
      expect_aborted
    };
    if (word[1] !== status) begin
      $error("frame %0d: record status %h, expected %h", number, word[1], status);
      errors_seen++;
    end
    if (word[4] !== corrections) begin
      $error("frame %0d: record counts %0d corrections, expected %0d", number, word[4],
             corrections);
      errors_seen++;
    end
    if ((word[5] & ~(32'd1 << FLT_BUS_TIMEOUT)) !== 32'(faults)) begin
      $error("frame %0d: record fault flags %h, expected %h", number, word[5], faults);
      errors_seen++;
    end
    if (word[6] !== {
          info.ref_failed, info.ref_used, 2'(1 + info.number % 3), 12'(info.height), 4'b0, 12'(info.width)
        }) begin
      $error("frame %0d: record geometry %h", number, word[6]);
      errors_seen++;
    end
    if (word[7] !== stats_crc) begin
      $error("frame %0d: statistics CRC %h, expected %h", number, word[7], stats_crc);
      errors_seen++;
    end
    stats_expected[number] = expect_stats;
    if (expect_stats) expect_block(number);
    if (!info.stats) begin
      for (int unsigned offset = 0; offset < BLOCK_BYTES; offset += 16) begin
        if (memory.exists(info.stats_base + offset)) begin
          $error("frame %0d: statistics block written with statistics off", number);
          errors_seen++;
          break;
        end
      end
    end
    if (!expect_aborted && frame_expected.exists(number)) begin
      foreach (frame_expected[number][addr]) expected[addr] = frame_expected[number][addr];
      frame_expected.delete(number);
    end
    if (!expect_aborted) begin
      if (word[2] !== crc32(y_bytes[number]) || word[3] !== crc32(uv_bytes[number])) begin
        $error("frame %0d: CRC %h %h, expected %h %h", number, word[2], word[3], crc32(
               y_bytes[number]), crc32(uv_bytes[number]));
        errors_seen++;
      end
    end
  endtask

  // Compare every expected plane and block byte of clean frames
  task automatic check_memory();
    int unsigned mismatches;
    mismatches = 0;
    foreach (expected[addr]) begin
      if (!memory.exists(addr) || memory[addr] !== expected[addr]) begin
        if (mismatches < 8) begin
          $error("memory at %h is %h, expected %h", addr, memory.exists(addr
                 ) ? memory[addr] : 8'hxx, expected[addr]);
        end
        mismatches++;
      end
    end
    if (mismatches != 0) errors_seen++;
    $display("memory: %0d bytes compared, %0d mismatches", expected.size(), mismatches);
  endtask

  task automatic wait_records(input int unsigned count);
    while (records_done < count) @(posedge clk);
  endtask

  function automatic frame_t make_frame(input int unsigned number, input int unsigned width,
                                        input int unsigned height, input format_e format,
                                        input int unsigned pad);
    frame_t info;
    int unsigned row_bytes;
    row_bytes = (format == FMT_P010) ? 2 * width : width;
    info.number = number;
    info.width = width;
    info.height = height;
    info.format = format;
    info.y_stride = row_bytes + 16 * pad;
    info.uv_stride = row_bytes + 16 * (pad + 1);
    info.y_base = 64'h1_0000_0000 + 64'h0010_0000 * number + 16 * $urandom_range(255);
    info.uv_base = 64'h2_0000_0000 + 64'h0010_0000 * number + 16 * $urandom_range(255);
    info.stats = 1'b0;
    info.stats_base = 64'h3_0000_0000 + 64'h0001_0000 * number + 16 * $urandom_range(255);
    info.test = 1'b0;
    info.second = 1'b0;
    info.expect_y = '0;
    info.expect_uv = '0;
    info.expect_stats = '0;
    info.error_word = -1;
    info.alternate = 1'b0;
    info.other_y_base = UNUSED_SET_LOW + 64'h0010_0000 * number;
    info.other_uv_base = UNUSED_SET_LOW + 64'h1_0000_0000 + 64'h0010_0000 * number;
    info.ref_used = 1'b0;
    info.ref_failed = 1'b0;
    info.read_error = 1'b0;
    return info;
  endfunction

  // Frames with the planes written out
  task automatic run_clean(input int unsigned count, input logic full_rate);
    int unsigned first;
    first = frame_number;
    for (int unsigned index = 0; index < count; index++) begin
      frame_t info;
      int unsigned width;
      width = 64 + 32 * $urandom_range(3);
      info = make_frame(
          frame_number,
          width,
          16 + 2 * $urandom_range(
              2
          ),
          format_e'($urandom_range(
              1
          )),
          $urandom_range(
              300)
      );
      info.stats = chance(stats_percent);
      grant_frame(info);
      stream_frame(info, info.height, full_rate);
      push_status(info.number, 1'b0);
      frame_number++;
      $display("[%0d] frame %0d: %0dx%0d %s%s streamed", cycle, info.number, info.width,
               info.height, info.format == FMT_P010 ? "P010" : "NV12",
               info.stats ? " with statistics" : "");
    end
    wait_records(frame_number);
    for (int unsigned number = first; number < frame_number; number++) begin
      check_frame(number, 1'b0, 1'b0);
    end
  endtask

  initial begin
    current_frame = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sample_salt = $urandom();
    uv_tail_held = 0;
    stats_percent = 0;
    fix_percent = 3;
    resp_limit = 16'hFFFF;
    error_end = 0;
    test_faults = 0;
    test_faults_expected = 0;
    inj_done_count = 0;
    stats_model_errors = 0;
    inj = '0;
    drop_percent = 25;
    latency_max = 300;
    latency_min = 1;
    void'($value$plusargs("latency=%d", latency_max));
    if (!$value$plusargs("aw_drop=%d", aw_drop_percent)) aw_drop_percent = drop_percent;
    gap_percent = 20;
    watchdog_limit = 2_000_000;
    error_index = -1;
    error_resp = 2'b10;
    hold_b = 1'b0;
    cycle = 0;
    last_due = 0;
    aw_count = 0;
    frame_number = 0;
    records_done = 0;
    errors_seen = 0;
    beat_stall_run = 0;
    beat_stall_max = 0;
    fifo_max = 0;
    timeout_faults = 0;
    bus_faults = 0;
    data_faults = 0;
    corrected_total = 0;
    flipping = 1'b0;
    bus_stalled = 1'b0;
    flip_bits = 1;
    rows_checked = 1'b1;
    shown_frame = -1;
    last_taken = -1;
    takes_seen = 0;
    takes_while_answering = 0;
    rows_compared = 0;
    crcs_compared = 0;
    error_holds = 0;
    cfg = '0;
    cfg.dma.meta_base = AXI_ADDR_W'(META_BASE);
    cfg.dma.resp_limit = 16'hFFFF;
    desc.desc_valid = 1'b0;
    desc.desc_tag = '0;
    desc.desc_frame = '0;
    desc.desc_test = 1'b0;
    desc.desc_test_second = 1'b0;
    desc.status_valid = 1'b0;
    desc.status_grid_valid = 1'b0;
    desc.status_grid_frame = '0;
    desc.status_tag = '0;
    desc.status_corrected = '0;
    desc.status_faults = '0;
    desc.status_aborted = 1'b0;
    desc.status_ref_used = 1'b0;
    desc.status_ref_failed = 1'b0;
    desc.status_read_error = 1'b0;
    y_in.valid = 1'b0;
    y_in.sof = 1'b0;
    y_in.eol = 1'b0;
    y_in.data = '0;
    uv_in.valid = 1'b0;
    uv_in.sof = 1'b0;
    uv_in.eol = 1'b0;
    uv_in.data = '0;
    $display("tb_dma: mode %s seed %0d, AWREADY dropped %0d%%", mode, seed, aw_drop_percent);

    repeat (4) @(negedge clk);
    rst = 1'b0;

    case (mode)
      "clean": begin
        run_clean(6, 1'b0);
        check_memory();
      end
      "errors": run_errors();
      "abort": run_aborts();
      "timeout": run_timeout();
      "reset": run_reset();
      "measure": run_measure();
      "ecc": run_ecc();
      "stats": run_stats();
      "stats_errors": run_stats_errors();
      "test_frame": run_test_frames();
      "inject": run_inject();
      "readout": run_readout();
      "flush": run_flush();
      "ecc_owner": run_ecc_owner();
      "ecc_split": run_ecc_split();
      "queue": run_queue();
      "fill": run_fill();
      "alternate": run_alternate();
      "rows": run_rows();
      "record_bits": run_record_bits();
      default: $fatal(1, "unknown mode %s", mode);
    endcase

    repeat (40) @(negedge clk);
    if (!u_dma.idle) begin
      $error("DMA not idle at the end");
      errors_seen++;
    end
    check_banks();
    if (rows_checked) begin
      $display("rows: %0d cycles compared, %0d takes, %0d with the reference still answered",
               rows_compared, takes_seen, takes_while_answering);
      $display("rows: %0d kept CRCs compared, %0d counts held by an error response", crcs_compared,
               error_holds);
    end
    if (test_faults != test_faults_expected) begin
      $error("%0d TEST_FRAME pulses, expected %0d", test_faults, test_faults_expected);
      errors_seen++;
    end
    if (errors_seen != 0) $fatal(1, "%0d checks failed", errors_seen);
    $display("%0d records, %0d cycles", records_done, cycle);
    $display("PASS");
    $finish;
  end

  // Error response on every burst position of a small frame
  task automatic run_errors();
    int unsigned positions;
    // Count the bursts of one 64x16 NV12 frame: 16 Y, 8 UV and the record
    positions = 25;
    for (int unsigned position = 0; position < positions; position++) begin
      frame_t info;
      logic   on_record;
      info = make_frame(frame_number, 64, 16, FMT_NV12, 0);
      // Keep the frame in one 4 KB page so the burst count is fixed
      info.y_base = 64'h1_0000_0000 + 64'h0010_0000 * frame_number;
      info.uv_base = 64'h2_0000_0000 + 64'h0010_0000 * frame_number;
      error_index = aw_count_base() + position;
      error_resp = position[0] ? 2'b11 : 2'b10;
      on_record = (position == positions - 1);
      grant_frame(info);
      stream_until_abort(info);
      wait_records(frame_number + 1);
      check_frame(frame_number, !on_record, !on_record);
      if (!bus_error_seen.exists(TAG_W'(frame_number))) begin
        $error("frame %0d: no bus error reported", frame_number);
        errors_seen++;
      end
      bus_error_seen.delete();
      $display("[%0d] frame %0d: error %0d on burst %0d checked", cycle, frame_number, error_resp,
               position);
      frame_number++;
      error_index = -1;
      run_clean(1, 1'b0);
    end
    if (bus_faults < positions) begin
      $error("%0d bus faults for %0d errors", bus_faults, positions);
      errors_seen++;
    end
  endtask

  function automatic int unsigned aw_count_base();
    return aw_count;
  endfunction

  // Stream, stop after a bus error of the frame, then push the status
  task automatic stream_until_abort(input frame_t info);
    logic stopped;
    stream_frame(info, info.height, 1'b0);
    stopped = bus_error_seen.exists(TAG_W'(info.number));
    push_status(info.number, stopped);
  endtask

  // Upsets in the Y FIFO: single flips corrected, double flips reported
  task automatic run_ecc();
    frame_t info;
    info = make_frame(frame_number, 64, 16, FMT_P010, 0);
    grant_frame(info);
    corrected_total = 0;
    flip_bits = 1;
    flipping = 1'b1;
    stream_frame(info, info.height, 1'b0);
    push_status(info.number, 1'b0);
    frame_number++;
    wait_records(frame_number);
    flipping = 1'b0;
    fifo_fixed[info.number] = corrected_total;
    check_frame(info.number, 1'b0, 1'b0);
    $display("[%0d] single flips: %0d corrected, %0d data faults", cycle, corrected_total,
             data_faults);
    if (corrected_total == 0 || data_faults != 0) begin
      $error("single flips not corrected quietly");
      errors_seen++;
    end

    // A double flip raises the fault and marks the frame, and the sequencer aborts it
    info = make_frame(frame_number, 64, 16, FMT_P010, 0);
    record_broken[info.number] = 1'b1;
    grant_frame(info);
    flip_bits   = 2;
    // Hold the bus so that words wait in the FIFO when they are hit
    bus_stalled = 1'b1;
    stream_frame(info, 6, 1'b0);
    flipping = 1'b1;
    while (flipping) @(negedge clk);
    bus_stalled = 1'b0;
    repeat (60) @(negedge clk);
    if (data_faults == 0) begin
      $error("double flips raised no fault");
      errors_seen++;
    end
    send_abort(TAG_W'(info.number));
    push_status(info.number, 1'b1);
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b1, 1'b0);
    $display("[%0d] double flips: %0d ECC_DATA pulses, frame aborted", cycle, data_faults);
    run_clean(2, 1'b0);
    check_memory();
  endtask

  // Aborts before any data and in the first rows
  task automatic run_aborts();
    for (int unsigned round = 0; round < 4; round++) begin
      frame_t info;
      run_clean(1, 1'b0);

      // Abort before its data reaches the DMA
      info = make_frame(frame_number, 64, 16, FMT_P010, 1);
      grant_frame(info);
      send_abort(TAG_W'(info.number));
      push_status(info.number, 1'b1);
      frame_number++;

      // Abort in the second row
      info = make_frame(frame_number, 96, 16, FMT_NV12, 2);
      grant_frame(info);
      stream_frame(info, 1 + round, 1'b0);
      @(negedge clk);
      y_in.valid  = 1'b0;
      uv_in.valid = 1'b0;
      send_abort(TAG_W'(info.number));
      push_status(info.number, 1'b1);
      frame_number++;

      run_clean(1, 1'b0);
      for (int unsigned number = frame_number - 3; number < frame_number - 1; number++) begin
        check_frame(number, 1'b1, 1'b0);
      end
      $display("[%0d] abort round %0d checked", cycle, round);
    end
    check_memory_clean();
  endtask

  // Compare only bytes of frames that were not aborted
  task automatic check_memory_clean();
    check_memory();
  endtask

  // Withheld response raises the timeout fault
  task automatic run_timeout();
    frame_t info;
    resp_limit = 16'd400;
    cfg.dma.resp_limit = resp_limit;
    run_clean(1, 1'b0);
    if (timeout_faults != 0) begin
      $error("timeout fault with responses inside the limit");
      errors_seen++;
    end
    hold_b = 1'b1;
    info   = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    grant_frame(info);
    stream_frame(info, info.height, 1'b0);
    push_status(info.number, 1'b0);
    frame_number++;
    repeat (2000) @(posedge clk);
    if (timeout_faults == 0) begin
      $error("no timeout fault with BVALID withheld");
      errors_seen++;
    end
    $display("[%0d] timeout faults %0d with BVALID withheld", cycle, timeout_faults);
    hold_b = 1'b0;
    wait_records(frame_number);
    check_frame(info.number, 1'b0, 1'b0);
    check_memory();
  endtask

  // Reset in mid-frame, then a frame whose first beat waits at reset release
  task automatic run_reset();
    frame_t info;
    info = make_frame(frame_number, 64, 16, FMT_P010, 0);
    grant_frame(info);
    fork
      stream_frame(info, info.height, 1'b0);
      repeat (300) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst = 1'b1;
    y_in.valid = 1'b0;
    uv_in.valid = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    memory.delete();
    frame_number = 16;
    records_done = frame_number;
    frame_expected.delete();
    last_due            = 0;
    info                = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    frames[info.number] = info;
    prepare_frame(info);
    cfg.dma.stats_enable     = 1'b0;
    cfg.dma.expect_crc_y     = '0;
    cfg.dma.expect_crc_uv    = '0;
    cfg.dma.expect_crc_stats = '0;
    cfg.dma.stats_base       = '0;
    cfg.dma.exposures        = 2'(1 + info.number % 3);
    desc.desc_test           = 1'b0;
    desc.desc_test_second    = 1'b0;
    cfg.geom.width           = WIDTH_W'(info.width);
    cfg.geom.height          = HEIGHT_W'(info.height);
    cfg.dma.format           = info.format;
    set_bases(info);
    cfg.dma.y_stride  = 16'(info.y_stride);
    cfg.dma.uv_stride = 16'(info.uv_stride);
    desc.desc_valid   = 1'b1;
    desc.desc_tag     = TAG_W'(info.number);
    desc.desc_frame   = info.number;
    rst               = 1'b0;
    fork
      begin
        do @(posedge clk); while (!desc.desc_ready);
        @(negedge clk);
        desc.desc_valid = 1'b0;
      end
      stream_frame(info, info.height, 1'b0);
    join
    push_status(info.number, 1'b0);
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b0, 1'b0);
    $display("[%0d] first frame after reset checked", cycle);
    run_clean(3, 1'b0);
    check_memory();
  endtask

  // Full-width frame at full rate with blanking
  task automatic run_measure();
    frame_t info;
    int unsigned rows;
    if (!$value$plusargs("rows=%d", rows)) rows = 32;
    latency_min = latency_max;
    info = make_frame(frame_number, MAX_WIDTH, rows, FMT_P010, 1);
    grant_frame(info);
    fork
      stream_measured(info);
    join
    push_status(info.number, 1'b0);
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b0, 1'b0);
    check_memory();
    $display("measure: width %0d, %0d rows, P010, %0d%% ready drops, responses after %0d cycles",
             MAX_WIDTH, rows, drop_percent, latency_max);
    $display("measure: peak plane FIFO occupancy %0d of %0d words", fifo_max, DMA_FIFO_DEPTH);
    $display("measure: longest input backpressure %0d cycles", beat_stall_max);
    $display("measure: largest lag behind the sensor %0d pairs (elastic buffer %0d pairs)",
             backlog_max, EB_DEPTH);
    if (backlog_max >= EB_DEPTH) begin
      $error("input fell %0d pairs behind, the elastic buffer would overflow", backlog_max);
      errors_seen++;
    end
  endtask

  // One line every 2,467 cycles with 1,920 pairs, as at 4400x2250 timing
  longint unsigned schedule_start;
  longint unsigned backlog_max;

  task automatic stream_measured(input frame_t info);
    gap_percent = 0;
    backlog_max = 0;
    schedule_start = cycle;
    for (int unsigned row = 0; row < info.height; row++) begin
      while (cycle < schedule_start + row * 2467) @(negedge clk);
      stream_row(info, row);
    end
  endtask

  task automatic stream_row(input frame_t info, input int unsigned row);
    for (int unsigned pair = 0; pair < info.width / 2; pair++) begin
      logic y_pending;
      logic uv_pending;
      y_in.valid = 1'b1;
      y_in.sof = (row == 0) && (pair == 0);
      y_in.eol = (pair == info.width / 2 - 1);
      y_in.data = {
        sample_at(info.number, 0, row, 2 * pair + 1), sample_at(info.number, 0, row, 2 * pair)
      };
      y_pending = 1'b1;
      uv_pending = row[0];
      if (row[0]) begin
        uv_in.valid = 1'b1;
        uv_in.sof = (row == 1) && (pair == 0);
        uv_in.eol = (pair == info.width / 2 - 1);
        uv_in.data = {
          sample_at(info.number, 1, row, 2 * pair + 1), sample_at(info.number, 1, row, 2 * pair)
        };
      end
      while (y_pending || uv_pending) begin
        @(posedge clk);
        if (y_in.valid && y_in.ready) y_pending = 1'b0;
        if (uv_in.valid && uv_in.ready) uv_pending = 1'b0;
        if ((y_in.valid && !y_in.ready) || (uv_in.valid && !uv_in.ready)) begin
          beat_stall_run++;
          if (beat_stall_run > beat_stall_max) beat_stall_max = beat_stall_run;
        end else begin
          beat_stall_run = 0;
        end
        @(negedge clk);
        if (!y_pending) y_in.valid = 1'b0;
        if (!uv_pending) uv_in.valid = 1'b0;
      end
      // Pairs a sensor would have added to the elastic buffer meanwhile
      if (cycle > schedule_start + row * 2467 + pair + 1
          && cycle - (schedule_start + row * 2467 + pair + 1) > backlog_max) begin
        backlog_max = cycle - (schedule_start + row * 2467 + pair + 1);
      end
    end
  endtask

  // Every bank released once, read in full when its block was written
  task automatic check_banks();
    int unsigned waited;
    waited = 0;
    while (bank_queue.size() != 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (bank_queue.size() != 0) begin
      $error("%0d statistics banks never released", bank_queue.size());
      errors_seen++;
    end
    foreach (bank_reads[number]) begin
      if (!bank_released.exists(number)) begin
        $error("bank of frame %0d not released", number);
        errors_seen++;
      end else if (frames.exists(number) && frames[number].error_word < 0) begin
        if ((!frames[number].stats && bank_released[number] != 0) || (stats_expected.exists(
                number
            ) && stats_expected[number] && bank_released[number] != STATS_WORDS)) begin
          $error("bank of frame %0d released after %0d reads", number, bank_released[number]);
          errors_seen++;
        end
      end
    end
    if (stats_model_errors != 0) errors_seen++;
    begin
      int unsigned fixed_sum;
      fixed_sum = 0;
      foreach (readout_fixed[number]) fixed_sum += readout_fixed[number];
      $display("statistics: %0d banks released, %0d corrections reported with the words read",
               bank_released.size(), fixed_sum);
    end
  endtask

  // Frames with and without statistics
  task automatic run_stats();
    stats_percent = 100;
    run_clean(3, 1'b0);
    stats_percent = 0;
    run_clean(2, 1'b0);
    stats_percent = 50;
    run_clean(5, 1'b0);
    check_memory();
  endtask

  // One frame with statistics and an error somewhere in the block
  typedef enum {
    ERROR_NONE,
    ERROR_FIRST,
    ERROR_LAST
  } burst_error_e;

  task automatic stats_frame(input int error_word, input burst_error_e error_burst,
                             input logic [1:0] resp, input logic expect_aborted,
                             input logic expect_bus, input string what);
    frame_t info;
    info = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    info.stats = 1'b1;
    info.error_word = error_word;
    record_broken[info.number] = (error_word >= 0);
    case (error_burst)
      ERROR_FIRST: error_end = (info.stats_base | 255) + 1;
      ERROR_LAST: error_end = info.stats_base + BLOCK_BYTES;
      default: error_end = 0;
    endcase
    error_resp = resp;
    grant_frame(info);
    stream_frame(info, info.height, 1'b0);
    push_status(info.number, 1'b0);
    frame_number++;
    wait_records(frame_number);
    error_end = 0;
    check_frame(info.number, expect_aborted, expect_bus);
    if (error_word >= 0) check_partial_block(info.number);
    if (expect_bus && !bus_error_seen.exists(TAG_W'(info.number))) begin
      $error("frame %0d: no bus error reported", info.number);
      errors_seen++;
    end
    bus_error_seen.delete();
    $display("[%0d] frame %0d: %s checked", cycle, info.number, what);
  endtask

  // Only words ahead of a read error may be written, each as read
  task automatic check_partial_block(input int unsigned number);
    frame_t info;
    int unsigned written;
    info = frames[number];
    written = 0;
    for (int word = 0; word < STATS_WORDS; word++) begin
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        longint unsigned addr;
        addr = info.stats_base + 16 * word + byte_index;
        if (!memory.exists(addr)) continue;
        if (word >= info.error_word) begin
          $error("frame %0d: block word %0d written at or after the read error at word %0d",
                 number, word, info.error_word);
          errors_seen++;
          return;
        end
        if (memory[addr] !== bank_words[number][word][8*byte_index+:8]) begin
          $error("frame %0d: block word %0d byte %0d is %h, expected %h", number, word, byte_index,
                 memory[addr], bank_words[number][word][8*byte_index+:8]);
          errors_seen++;
          return;
        end
        written++;
      end
    end
    $display("[%0d] frame %0d: %0d block bytes written ahead of the read error at word %0d", cycle,
             number, written, info.error_word);
  endtask

  task automatic run_stats_errors();
    int unsigned faults_before;
    stats_percent = 100;
    run_clean(1, 1'b0);

    // SLVERR on the last statistics burst, DECERR on the first
    faults_before = bus_faults;
    stats_frame(-1, ERROR_LAST, 2'b10, 1'b1, 1'b1, "SLVERR on the last statistics burst");
    run_clean(1, 1'b0);
    stats_frame(-1, ERROR_FIRST, 2'b11, 1'b1, 1'b1, "DECERR on the first statistics burst");
    if (bus_faults != faults_before + 2) begin
      $error("%0d bus faults for two error responses", bus_faults - faults_before);
      errors_seen++;
    end
    run_clean(1, 1'b0);

    // Double-bit error read from the bank
    stats_frame($urandom_range(STATS_WORDS - 1), ERROR_NONE, 2'b10, 1'b1, 1'b0,
                "bank read error at a random word");
    stats_frame(0, ERROR_NONE, 2'b10, 1'b1, 1'b0, "bank read error on the first word");
    stats_frame(STATS_WORDS - 1, ERROR_NONE, 2'b10, 1'b1, 1'b0, "bank read error on the last word");
    run_clean(2, 1'b0);

    // An aborted frame with statistics on has no bank
    begin
      frame_t info;
      info = make_frame(frame_number, 64, 16, FMT_P010, 1);
      info.stats = 1'b1;
      grant_frame(info);
      send_abort(TAG_W'(info.number));
      push_status(info.number, 1'b1);
      frame_number++;
      run_clean(1, 1'b0);
      check_frame(frame_number - 2, 1'b1, 1'b0);
    end
    check_memory();
  endtask

  // Test frames: compare with the expected CRCs
  task automatic test_frame(input logic stats_on, input logic [31:0] y_flip,
                            input logic [31:0] uv_flip, input logic [31:0] stats_flip,
                            input int unsigned stop_row, input int error_word, input string what,
                            input logic second = 1'b0);
    logic aborted;
    frame_t info;
    int unsigned expected_before;
    info = make_frame(
        frame_number,
        64 + 32 * $urandom_range(
            3
        ),
        16,
        format_e'($urandom_range(
            1
        )),
        $urandom_range(
            4)
    );
    info.test = 1'b1;
    info.second = second;
    info.stats = stats_on;
    info.error_word = error_word;
    record_broken[info.number] = (error_word >= 0);
    aborted = (stop_row < info.height) || (error_word >= 0);
    frames[info.number] = info;
    prepare_frame(info);
    if (stats_on) begin
      bank_words[info.number] = {};
      for (int word = 0; word < STATS_WORDS; word++) begin
        bank_words[info.number].push_back(random_word());
      end
      info.expect_stats = block_crc(info.number) ^ stats_flip;
    end
    info.expect_y   = crc32(y_bytes[info.number]) ^ y_flip;
    info.expect_uv  = crc32(uv_bytes[info.number]) ^ uv_flip;
    expected_before = test_faults_expected;
    grant_frame(info);
    stream_frame(info, stop_row, 1'b0);
    if (stop_row < info.height) begin
      send_abort(TAG_W'(info.number));
      push_status(info.number, 1'b1);
    end else begin
      push_status(info.number, 1'b0);
    end
    frame_number++;
    wait_records(frame_number);
    repeat (2) @(posedge clk);
    check_frame(info.number, aborted, 1'b0);
    if (error_word >= 0) check_partial_block(info.number);
    if (test_faults != test_faults_expected) begin
      $error("frame %0d: %0d TEST_FRAME pulses, expected %0d", info.number, test_faults,
             test_faults_expected);
      errors_seen++;
    end
    $display("[%0d] test frame %0d: %s, %0d TEST_FRAME pulse", cycle, info.number, what,
             test_faults_expected - expected_before);
  endtask

  task automatic run_test_frames();
    run_clean(1, 1'b0);
    test_frame(1'b0, 0, 0, 0, 1000, -1, "match without statistics");
    test_frame(1'b1, 0, 0, 0, 1000, -1, "match with statistics");
    test_frame(1'b0, 32'h0000_0001, 0, 0, 1000, -1, "Y CRC differs");
    test_frame(1'b0, 0, 32'h8000_0000, 0, 1000, -1, "UV CRC differs");
    test_frame(1'b1, 0, 0, 32'h0001_0000, 1000, -1, "statistics CRC differs");
    test_frame(1'b1, 0, 0, 0, 3, -1, "aborted");
    test_frame(1'b0, 32'h0000_0100, 0, 0, 5, -1, "aborted with a Y CRC difference");
    test_frame(1'b1, 0, 0, 0, 1000, $urandom_range(STATS_WORDS - 1), "read error in the block");

    // Second frames of a sequence, checked against the second expected set
    test_frame(1'b0, 0, 0, 0, 1000, -1, "second frame, match without statistics", 1'b1);
    test_frame(1'b1, 0, 0, 0, 1000, -1, "second frame, match with statistics", 1'b1);
    test_frame(1'b0, 0, 0, 0, 1000, -1, "first frame of a pair", 1'b0);
    test_frame(1'b0, 32'h0040_0000, 0, 0, 1000, -1, "second frame, Y CRC differs", 1'b1);
    test_frame(1'b0, 0, 32'h0000_0010, 0, 1000, -1, "second frame, UV CRC differs", 1'b1);
    test_frame(1'b1, 0, 0, 32'h2000_0000, 1000, -1, "second frame, statistics CRC differs", 1'b1);
    test_frame(1'b1, 0, 0, 0, 4, -1, "second frame aborted", 1'b1);
    run_clean(1, 1'b0);
    check_memory();
  endtask

  // Injection into each FIFO: one flip corrected, two reported
  task automatic inject_frame(input inj_target_e target, input logic double_flip);
    frame_t info;
    int unsigned before_done;
    int unsigned before_data;
    logic expect_aborted;
    info = make_frame(frame_number, 64, 16, format_e'($urandom_range(1)), 0);
    info.stats = (target == INJ_DMA_STATS);
    before_done = inj_done_count;
    before_data = data_faults;
    corrected_total = 0;
    arm_injection(target, double_flip, $urandom_range(HALF_CODE_W - 2));
    grant_frame(info);

    // Every flipped word belongs to this frame, which a double flip aborts
    expect_aborted = double_flip;
    fifo_fixed[info.number] = double_flip ? 0 : 1;
    record_broken[info.number] = double_flip;
    if (double_flip && target != INJ_DMA_STATS) begin
      fork
        begin
          while (data_faults == before_data) @(posedge clk);
          send_abort(TAG_W'(info.number));
        end
      join_none
      stream_frame(info, info.height, 1'b0);
      while (data_faults == before_data) @(posedge clk);
      repeat (4) @(posedge clk);
      push_status(info.number, 1'b1);
    end else begin
      stream_frame(info, info.height, 1'b0);
      push_status(info.number, 1'b0);
    end
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, expect_aborted, 1'b0);
    if (inj_done_count != before_done + 1 || inj.arm) begin
      $error("target %0d: %0d flips applied", target, inj_done_count - before_done);
      errors_seen++;
    end
    if (!double_flip && (corrected_total != 1 || data_faults != before_data)) begin
      $error("target %0d: single flip gave %0d corrections and %0d ECC_DATA", target,
             corrected_total, data_faults - before_data);
      errors_seen++;
    end
    if (double_flip && data_faults == before_data) begin
      $error("target %0d: double flip raised no ECC_DATA", target);
      errors_seen++;
    end
    $display("[%0d] target %0d, %s flip: %0d corrected, %0d ECC_DATA", cycle, target,
             double_flip ? "double" : "single", corrected_total, data_faults - before_data);
  endtask

  task automatic run_inject();
    inj_target_e targets[3];
    targets = '{INJ_DMA_Y_FIFO, INJ_DMA_UV_FIFO, INJ_DMA_STATS};
    stats_percent = 100;
    run_clean(1, 1'b0);
    foreach (targets[index]) begin
      inject_frame(targets[index], 1'b0);
      inject_frame(targets[index], 1'b1);
      run_clean(1, 1'b0);
    end

    // A target of another unit is never applied here
    arm_injection(INJ_STATS_BANK, 1'b0, 3);
    run_clean(1, 1'b0);
    if (!inj.arm) begin
      $error("injection for another unit was applied");
      errors_seen++;
    end
    inj.arm = 1'b0;
    check_memory();
  endtask

  // Corrections on every word read, with read errors and statistics FIFO flips
  task automatic run_readout();
    stats_percent = 100;
    fix_percent   = 100;
    run_clean(2, 1'b0);
    stats_frame($urandom_range(STATS_WORDS - 1), ERROR_NONE, 2'b10, 1'b1, 1'b0,
                "bank read error with every word corrected");
    inject_frame(INJ_DMA_STATS, 1'b0);
    inject_frame(INJ_DMA_STATS, 1'b1);
    test_frame(1'b1, 0, 0, 0, 1000, 0, "read error on the first word");
    test_frame(1'b1, 0, 0, 32'h0000_0002, 1000, -1, "statistics CRC differs, every word corrected");
    run_clean(1, 1'b0);
    fix_percent = 3;
    check_memory();
  endtask

  // Offer beats of a frame until one is held for 20 cycles
  task automatic offer_until_held(input frame_t info);
    int unsigned held;
    for (int unsigned pair = 0; pair < info.width / 2; pair++) begin
      held = 0;
      @(negedge clk);
      y_in.valid = 1'b1;
      y_in.sof = (pair == 0);
      y_in.eol = 1'b0;
      y_in.data = {
        sample_at(info.number, 0, 0, 2 * pair + 1), sample_at(info.number, 0, 0, 2 * pair)
      };
      do begin
        @(posedge clk);
        if (!y_in.ready) held++;
      end while (!y_in.ready && held < 20);
      if (held >= 20) return;
      @(negedge clk);
      y_in.valid = 1'b0;
    end
    $error("frame %0d: input never held", info.number);
    errors_seen++;
  endtask

  // Flush with the DMA input held: the intake holds the first beats of a
  // frame whose descriptor waits for a slot, and the beat behind them is
  // withdrawn a cycle after the abort, as the flushed colour unit does
  task automatic run_flush();
    frame_t info;
    int unsigned first;
    run_clean(1, 1'b0);
    first  = frame_number;
    hold_b = 1'b1;
    for (int index = 0; index < 2; index++) begin
      info = make_frame(frame_number, 64, 8, FMT_NV12, 0);
      grant_frame(info);
      stream_frame(info, info.height, 1'b0);
      push_status(info.number, 1'b0);
      frame_number++;
    end
    info = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    fork
      grant_frame(info);
    join_none
    offer_until_held(info);
    if (!(y_in.valid && !y_in.ready && u_dma.used == '1 && u_dma.u_y.skid_valid
          && u_dma.u_y.skid_sof)) begin
      $error("flush case not reached: the input is not held behind a SOF");
      errors_seen++;
    end
    $display("[%0d] frame %0d: input held with both slots in use, flush and abort", cycle,
             info.number);
    @(negedge clk);
    desc.abort     = 1'b1;
    desc.abort_tag = TAG_W'(info.number);
    @(negedge clk);
    desc.abort  = 1'b0;
    y_in.valid  = 1'b0;
    uv_in.valid = 1'b0;
    fork
      push_status(info.number, 1'b1);
    join_none
    frame_number++;
    repeat (200) @(negedge clk);
    hold_b = 1'b0;
    wait_records(frame_number);
    check_frame(first, 1'b0, 1'b0);
    check_frame(first + 1, 1'b0, 1'b0);
    check_frame(first + 2, 1'b1, 1'b0);
    run_clean(1, 1'b0);

    // The intake holds a SOF of the next frame behind the end of this one,
    // which still waits for its last chroma beats when the next is aborted
    info = make_frame(frame_number, 64, 8, FMT_P010, 0);
    grant_frame(info);
    uv_tail_held = 2;
    stream_frame(info, info.height, 1'b0);
    uv_tail_held = 0;
    push_status(info.number, 1'b0);
    frame_number++;
    begin
      frame_t next;
      next = make_frame(frame_number, 64, 16, FMT_NV12, 0);
      grant_frame(next);
      offer_until_held(next);
      if (!(u_dma.aborted == '0 && u_dma.u_y.skid_valid && u_dma.u_y.skid_sof)) begin
        $error("flush case not reached: no SOF held behind an unfinished frame");
        errors_seen++;
      end
      $display("[%0d] frame %0d: SOF held behind frame %0d, flush and abort", cycle, next.number,
               info.number);
      @(negedge clk);
      desc.abort     = 1'b1;
      desc.abort_tag = TAG_W'(next.number);
      @(negedge clk);
      desc.abort = 1'b0;
      y_in.valid = 1'b0;
      push_status(next.number, 1'b1);
      send_uv_tail(info, 2);
      frame_number++;
    end
    run_clean(2, 1'b0);
    check_frame(frame_number - 4, 1'b0, 1'b0);
    check_frame(frame_number - 3, 1'b1, 1'b0);
    check_memory();
  endtask

  // Flips forced into the W and B order queues at the push of a burst of a
  // chosen frame, on top of those injected through inj
  localparam int unsigned W_ORDER_CODE_W = 8 + RAM_CHECK_W;
  localparam int unsigned B_ORDER_CODE_W = 3 + RAM_CHECK_W;
  localparam int unsigned LEDGER_CODE_W = 12 + RAM_CHECK_W;

  typedef struct {
    int unsigned owner;
    logic        record;
    logic [15:0] mask;
  } order_flip_t;

  order_flip_t w_order_requests[$];
  order_flip_t b_order_requests[$];
  logic [W_ORDER_CODE_W-1:0] w_order_flip;
  logic [B_ORDER_CODE_W-1:0] b_order_flip;

  initial begin
    w_order_flip = '0;
    b_order_flip = '0;
    force u_dma.u_write.u_w_order.inject = u_dma.u_write.order_inject ^ w_order_flip;
    force u_dma.u_issue.u_b_order.inject = u_dma.u_issue.b_order_inject ^ b_order_flip;
  end

  // Frame whose plane or statistics bytes hold an address, -1 for none
  function automatic int owner_of(input longint unsigned addr);
    foreach (frames[number]) begin
      frame_t info;
      info = frames[number];
      if (addr >= info.y_base && addr < info.y_base + info.y_stride * info.height) return number;
      if (addr >= info.uv_base && addr < info.uv_base + info.uv_stride * info.height / 2)
        return number;
      if (info.stats && addr >= info.stats_base && addr < info.stats_base + BLOCK_BYTES)
        return number;
    end
    return -1;
  endfunction

  // Whether a granted burst is the one a flip request names
  function automatic logic flip_matches(input order_flip_t request, input longint unsigned addr);
    if (request.record) return addr == META_BASE + 32 * (request.owner % 16);
    return owner_of(addr) == int'(request.owner);
  endfunction

  always @(negedge clk) begin
    w_order_flip = '0;
    b_order_flip = '0;
    if (!rst && u_dma.issue && !u_dma.issue_discard) begin
      longint unsigned addr;
      addr = longint'(u_dma.u_issue.issue_addr);
      if (w_order_requests.size() != 0 && flip_matches(w_order_requests[0], addr)) begin
        w_order_flip = W_ORDER_CODE_W'(w_order_requests[0].mask);
        $display("[%0d] W order entry of a frame %0d %s burst flipped with %h", cycle,
                 w_order_requests[0].owner, w_order_requests[0].record ? "record" : "data",
                 w_order_flip);
        void'(w_order_requests.pop_front());
      end
      if (b_order_requests.size() != 0 && flip_matches(b_order_requests[0], addr)) begin
        b_order_flip = B_ORDER_CODE_W'(b_order_requests[0].mask);
        $display("[%0d] B order entry of a frame %0d %s burst flipped with %h", cycle,
                 b_order_requests[0].owner, b_order_requests[0].record ? "record" : "data",
                 b_order_flip);
        void'(b_order_requests.pop_front());
      end
    end
  end

  function automatic logic [15:0] order_mask(input int unsigned code_w, input logic double_flip);
    // Flip the two top check bits for a double error, so the entry still reads right
    if (double_flip) return 16'(3) << (code_w - 2);
    return 16'(1) << $urandom_range(code_w - 1);
  endfunction

  function automatic order_flip_t order_request(input int unsigned owner, input int unsigned code_w,
                                                input logic double_flip);
    order_flip_t request;
    request.owner  = owner;
    request.record = 1'b0;
    request.mask   = order_mask(code_w, double_flip);
    return request;
  endfunction

  // Arm an injection once a plane FIFO holds this many words
  task automatic arm_at_count(input inj_target_e target, input logic double_flip,
                              input int unsigned words);
    int unsigned plane;
    plane = (target == INJ_DMA_UV_FIFO) ? 1 : 0;
    while (u_dma.data_count[plane] < words) @(negedge clk);
    arm_injection(target, double_flip, $urandom_range(HALF_CODE_W - 2));
    while (inj.arm) @(negedge clk);
  endtask

  typedef enum {
    STORE_Y,
    STORE_UV,
    STORE_STATS,
    STORE_W_ORDER,
    STORE_B_ORDER
  } store_e;

  // A double-bit error in a word of a frame whose pixels have all entered
  // the DMA, with the next frame's descriptor taken: the frame's own record
  // is aborted with the recovery bit and ECC_DATA. The next one is clean
  // after a FIFO word, and aborted too after a queue entry, which names no
  // frame; the testbench then aborts it as the recovery does.
  task automatic owner_case(input store_e store);
    frame_t info;
    frame_t next;
    int unsigned before_data;
    int unsigned waited;
    info = make_frame(frame_number, 64, 16, FMT_P010, 0);
    info.stats = 1'b1;
    record_broken[info.number] = 1'b1;
    before_data = data_faults;
    bus_stalled = 1'b1;
    grant_frame(info);
    fork
      if (store == STORE_Y) arm_at_count(INJ_DMA_Y_FIFO, 1'b1, 64);
      if (store == STORE_UV) arm_at_count(INJ_DMA_UV_FIFO, 1'b1, 32);
    join_none
    stream_frame(info, info.height, 1'b0);
    push_status(info.number, 1'b0);
    frame_number++;
    next = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    next.stats = 1'b1;
    grant_frame(next);
    if (data_faults != before_data) begin
      $error("%s: ECC_DATA before the flipped word was read", store.name());
      errors_seen++;
    end
    case (store)
      STORE_STATS: arm_injection(INJ_DMA_STATS, 1'b1, $urandom_range(HALF_CODE_W - 2));
      STORE_W_ORDER: w_order_requests.push_back(order_request(info.number, W_ORDER_CODE_W, 1'b1));
      STORE_B_ORDER: b_order_requests.push_back(order_request(info.number, B_ORDER_CODE_W, 1'b1));
      default: ;
    endcase
    $display("[%0d] frame %0d in the DMA, frame %0d queued, bus released", cycle, info.number,
             next.number);
    bus_stalled = 1'b0;
    waited = 0;
    while (data_faults == before_data && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (data_faults == before_data) begin
      $error("%s: double flip raised no ECC_DATA", store.name());
      errors_seen++;
    end
    @(negedge clk);
    if (store == STORE_W_ORDER || store == STORE_B_ORDER) begin
      record_broken[next.number] = 1'b1;
      send_abort(TAG_W'(next.number));
      push_status(next.number, 1'b1);
    end else begin
      stream_frame(next, next.height, 1'b0);
      push_status(next.number, 1'b0);
    end
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b1, 1'b0);
    check_frame(next.number, record_broken.exists(next.number), 1'b0);
    $display("[%0d] %s double flip: frame %0d aborted with ECC_DATA, frame %0d %s", cycle,
             store.name(), info.number, next.number, record_broken.exists(next.number
             ) ? "aborted" : "clean");
  endtask

  task automatic run_ecc_owner();
    // A failed queue entry stops the answered-row counts, which the model leaves out
    rows_checked  = 1'b0;
    stats_percent = 100;
    run_clean(1, 1'b0);
    for (int store = STORE_Y; store <= STORE_B_ORDER; store++) begin
      owner_case(store_e'(store));
      run_clean(1, 1'b0);
    end
    check_memory();
  endtask

  // One corrected flip in each DMA FIFO for each of two frames whose words
  // are in the FIFOs together; each record counts its own
  task automatic run_ecc_split();
    frame_t info;
    frame_t next;
    int unsigned before_fixed;
    stats_percent = 100;
    run_clean(1, 1'b0);
    before_fixed = corrected_total;
    info = make_frame(frame_number, 64, 16, FMT_P010, 0);
    info.stats = 1'b1;
    bus_stalled = 1'b1;
    grant_frame(info);
    fork
      begin
        arm_at_count(INJ_DMA_Y_FIFO, 1'b0, 40);
        arm_at_count(INJ_DMA_UV_FIFO, 1'b0, 20);
      end
    join_none
    stream_frame(info, info.height, 1'b0);
    push_status(info.number, 1'b0);
    frame_number++;
    next = make_frame(frame_number, 64, 16, FMT_P010, 0);
    next.stats = 1'b1;
    grant_frame(next);
    fork
      begin
        arm_injection(INJ_DMA_Y_FIFO, 1'b0, $urandom_range(HALF_CODE_W - 1));
        while (inj.arm) @(negedge clk);
        arm_injection(INJ_DMA_UV_FIFO, 1'b0, $urandom_range(HALF_CODE_W - 1));
        while (inj.arm) @(negedge clk);
      end
    join_none
    stream_rows(next, 0, 4, 1'b0);
    if (inj.arm) begin
      $error("flips for frame %0d not applied while its first rows entered", next.number);
      errors_seen++;
    end
    fifo_fixed[info.number] = 5;
    fifo_fixed[next.number] = 5;
    w_order_requests.push_back(order_request(info.number, W_ORDER_CODE_W, 1'b0));
    w_order_requests.push_back(order_request(next.number, W_ORDER_CODE_W, 1'b0));
    b_order_requests.push_back(order_request(next.number, B_ORDER_CODE_W, 1'b0));
    b_order_requests.push_front(order_request(info.number, B_ORDER_CODE_W, 1'b0));
    arm_injection(INJ_DMA_STATS, 1'b0, $urandom_range(HALF_CODE_W - 1));
    $display("[%0d] words of frames %0d and %0d in the FIFOs, bus released", cycle, info.number,
             next.number);
    bus_stalled = 1'b0;
    fork
      begin
        while (records_done <= info.number) @(negedge clk);
        while (inj.arm) @(negedge clk);
        arm_injection(INJ_DMA_STATS, 1'b0, $urandom_range(HALF_CODE_W - 1));
      end
    join_none
    stream_rows(next, 4, next.height, 1'b0);
    push_status(next.number, 1'b0);
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b0, 1'b0);
    check_frame(next.number, 1'b0, 1'b0);
    if (corrected_total - before_fixed != 10 || w_order_requests.size() != 0
        || b_order_requests.size() != 0 || inj.arm) begin
      $error("%0d corrections reported for 10 flips, %0d W and %0d B order flips not applied",
             corrected_total - before_fixed, w_order_requests.size(), b_order_requests.size());
      errors_seen++;
    end
    $display("[%0d] frames %0d and %0d: five corrections each, %0d in all", cycle, info.number,
             next.number, corrected_total - before_fixed);

    // The response-order entry of a record burst is read after that record
    // was sent: its correction goes to the next frame's record, whose
    // descriptor comes only later here
    begin
      order_flip_t request;
      request = order_request(frame_number, B_ORDER_CODE_W, 1'b0);
      request.record = 1'b1;
      b_order_requests.push_back(request);
      fifo_fixed[frame_number+1] = 1;
    end
    run_clean(1, 1'b0);
    if (b_order_requests.size() != 0) begin
      $error("no record burst of frame %0d flipped", frame_number - 1);
      errors_seen++;
    end
    run_clean(1, 1'b0);
    check_memory();
  endtask

  // Flips injected into the burst, W order and response order queues
  int unsigned ledger_w_uses;
  int unsigned ledger_b_uses;
  int unsigned entries_passed;
  int unsigned words_purged;

  // Count the ways round a failed entry
  always @(posedge clk) begin
    if (rst) begin
      ledger_w_uses  = 0;
      ledger_b_uses  = 0;
      entries_passed = 0;
      words_purged   = 0;
    end else begin
      if (u_dma.u_write.order_pop && u_dma.u_write.head_broken) begin
        if (u_dma.u_write.ledger_sent) ledger_w_uses++;
        else entries_passed++;
      end
      if (u_dma.response && u_dma.u_issue.head_broken) ledger_b_uses++;
      if (u_dma.u_y.burst_skip) entries_passed++;
      if (u_dma.u_uv.burst_skip) entries_passed++;
      for (int source = 0; source < 3; source++) begin
        if (u_dma.purge[source]) words_purged++;
      end
    end
  end

  localparam int unsigned BURST_CODE_W = AXI_ADDR_W - 4 + 4 + 1 + RAM_CHECK_W;

  function automatic logic is_burst_queue(input inj_target_e target);
    return target == INJ_DMA_Y_BURST || target == INJ_DMA_UV_BURST;
  endfunction

  function automatic int unsigned code_width(input inj_target_e target);
    if (is_burst_queue(target)) return BURST_CODE_W;
    if (target == INJ_DMA_W_ORDER) return W_ORDER_CODE_W;
    if (target == INJ_DMA_LEDGER) return LEDGER_CODE_W;
    return B_ORDER_CODE_W;
  endfunction

  // Arm a flip once the plane FIFO holds this many words, so that it lands
  // in an entry from the middle of the frame
  task automatic arm_burst_at(input inj_target_e target, input logic double_flip,
                              input int unsigned bit_index, input int unsigned words);
    int unsigned plane;
    plane = (target == INJ_DMA_UV_BURST) ? 1 : 0;
    while (u_dma.data_count[plane] < words) @(negedge clk);
    arm_injection(target, double_flip, bit_index);
  endtask

  task automatic wait_data_fault(input int unsigned earlier, input string what);
    int unsigned waited;
    waited = 0;
    while (data_faults == earlier && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (data_faults == earlier) begin
      $error("%s: no ECC_DATA", what);
      errors_seen++;
    end
  endtask

  task automatic check_applied(input int unsigned earlier, input string what);
    if (inj_done_count != earlier + 1 || inj.arm) begin
      $error("%s: %0d flips applied", what, inj_done_count - earlier);
      errors_seen++;
    end
  endtask

  // Hold two frames in the DMA, the first with all its words and the second
  // with its first rows, and flip an entry of the first. A double flip
  // aborts both, a single one is counted in the first frame's record.
  task automatic queue_case(input inj_target_e target, input string field,
                            input int unsigned bit_index, input logic double_flip,
                            input logic dropped_entry);
    frame_t first;
    frame_t second;
    int unsigned before_data;
    int unsigned before_done;
    int unsigned before_fixed;
    string what;
    int unsigned w_uses_before;
    int unsigned b_uses_before;
    int unsigned passed_before;
    int unsigned purged_before;
    what = $sformatf("target %0d %s %s flip", target, field, double_flip ? "double" : "single");
    w_uses_before = ledger_w_uses;
    b_uses_before = ledger_b_uses;
    passed_before = entries_passed;
    purged_before = words_purged;
    first = make_frame(frame_number, 64, 16, FMT_P010, 0);
    before_data = data_faults;
    before_done = inj_done_count;
    before_fixed = corrected_total;
    bus_stalled = 1'b1;
    grant_frame(first);
    if (is_burst_queue(target)) begin
      fork
        arm_burst_at(target, double_flip, bit_index, (target == INJ_DMA_UV_BURST) ? 32 : 64);
      join_none
    end
    stream_frame(first, first.height, 1'b0);
    push_status(first.number, 1'b0);
    frame_number++;
    second = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    grant_frame(second);
    stream_rows(second, 0, 4, 1'b0);
    if (u_dma.used != 2'b11) begin
      $error("%s: two frames not held", what);
      errors_seen++;
    end

    // Flip the next order entry, of a sent burst or of a dropped one
    if (!is_burst_queue(target)) begin
      arm_injection(target, double_flip, bit_index);
      if (dropped_entry) begin
        send_abort(TAG_W'(first.number));
      end
    end
    $display("[%0d] %s: frames %0d and %0d held, bus released", cycle, what, first.number,
             second.number);
    bus_stalled = 1'b0;

    if (double_flip) begin
      record_broken[first.number]  = 1'b1;
      record_broken[second.number] = 1'b1;
      wait_data_fault(before_data, what);
      send_abort(TAG_W'(second.number));
      push_status(second.number, 1'b1);
    end else begin
      fifo_fixed[first.number] = 1;
      stream_rows(second, 4, second.height, 1'b0);
      push_status(second.number, 1'b0);
    end
    frame_number++;
    wait_records(frame_number);
    while (u_dma.resync) @(posedge clk);
    check_frame(first.number, double_flip, 1'b0);
    check_frame(second.number, double_flip, 1'b0);
    check_applied(before_done, what);
    if (!double_flip && (corrected_total - before_fixed != 1 || data_faults != before_data)) begin
      $error("%s: %0d corrections and %0d ECC_DATA", what, corrected_total - before_fixed,
             data_faults - before_data);
      errors_seen++;
    end
    $display("[%0d] %s: frames %0d and %0d %s", cycle, what, first.number, second.number,
             double_flip ? "aborted with ECC_DATA" : "clean, one correction");
    $display(
        "[%0d] %s: ledger used %0d times on W and %0d on B, %0d entries passed over, %0d words purged",
        cycle, what, ledger_w_uses - w_uses_before, ledger_b_uses - b_uses_before,
        entries_passed - passed_before, words_purged - purged_before);
    if (double_flip && !recovered_as_expected(
            target, dropped_entry, w_uses_before, b_uses_before, passed_before
        )) begin
      $error("%s: the failed entry was not handled as its queue requires", what);
      errors_seen++;
    end
  endtask

  // A failed burst queue entry and a failed W order entry of a dropped burst
  // are passed over, a failed order entry of a sent burst is read from the
  // ledger, and a failed ledger entry leaves both order queues in use
  function automatic logic recovered_as_expected(
      input inj_target_e target, input logic dropped_entry, input int unsigned w_uses_before,
      input int unsigned b_uses_before, input int unsigned passed_before);
    if (target == INJ_DMA_LEDGER) begin
      return ledger_w_uses == w_uses_before && ledger_b_uses == b_uses_before
          && entries_passed == passed_before;
    end
    if (is_burst_queue(target) || dropped_entry) return entries_passed == passed_before + 1;
    if (target == INJ_DMA_W_ORDER) return ledger_w_uses == w_uses_before + 1;
    return ledger_b_uses == b_uses_before + 1;
  endfunction

  // A double flip in the response-order entry of a record burst leaves that
  // record as written and aborts the frame held behind it. In the ledger
  // entry of a record burst it is found before the record's first beat is
  // loaded, so both records are aborted.
  task automatic record_entry_case(input inj_target_e target);
    frame_t first;
    frame_t second;
    int unsigned before_data;
    int unsigned before_done;
    logic ledger;
    string what;
    ledger = (target == INJ_DMA_LEDGER);
    what = ledger ? "record ledger entry" : "record response-order entry";
    first = make_frame(frame_number, 64, 8, FMT_P010, 0);
    before_data = data_faults;
    before_done = inj_done_count;
    hold_b = 1'b1;
    grant_frame(first);
    stream_frame(first, first.height, 1'b0);
    push_status(first.number, 1'b0);
    frame_number++;
    second = make_frame(frame_number, 64, 16, FMT_NV12, 0);
    grant_frame(second);
    while (u_dma.u_slots.slot_queued[u_dma.record_ptr] != 0
           || !u_dma.u_slots.stats_done[u_dma.record_ptr]) begin
      @(negedge clk);
    end
    if (u_dma.u_slots.record_issued != '0) begin
      $error("record of frame %0d issued before the flip was armed", first.number);
      errors_seen++;
    end
    arm_injection(target, 1'b1, $urandom_range(code_width(target) - 2));
    $display("[%0d] frame %0d: every data burst issued, responses released", cycle, first.number);
    hold_b = 1'b0;
    record_broken[first.number] = ledger;
    record_broken[second.number] = 1'b1;
    wait_data_fault(before_data, what);
    send_abort(TAG_W'(second.number));
    push_status(second.number, 1'b1);
    frame_number++;
    wait_records(frame_number);
    check_frame(first.number, ledger, 1'b0);
    check_frame(second.number, 1'b1, 1'b0);
    check_applied(before_done, what);
    if (done_aborted[TAG_W'(first.number)] !== ledger) begin
      $error("frame %0d: done reported aborted %b", first.number,
             done_aborted[TAG_W'(first.number)]);
      errors_seen++;
    end
    $display("[%0d] %s double flip: frame %0d %s, frame %0d aborted", cycle, what, first.number,
             ledger ? "aborted" : "as written", second.number);
  endtask

  task automatic run_queue();
    string queue;
    inj_target_e target;
    string names[$];
    int unsigned bits[$];
    if (!$value$plusargs("queue=%s", queue)) queue = "y_burst";
    rows_checked = 1'b0;
    // Codeword bits 0 and up hold the slot, then the length, then the address or
    // source, and in the ledger the W order position after the source
    case (queue)
      "y_burst", "uv_burst": begin
        target = (queue == "y_burst") ? INJ_DMA_Y_BURST : INJ_DMA_UV_BURST;
        names  = '{"slot", "length", "address"};
        bits   = '{0, 2, 20};
      end
      "w_order": begin
        target = INJ_DMA_W_ORDER;
        names  = '{"slot", "length", "source"};
        bits   = '{0, 3, 6};
      end
      "b_order": begin
        target = INJ_DMA_B_ORDER;
        names  = '{"slot", "source"};
        bits   = '{0, 1};
      end
      "ledger": begin
        target = INJ_DMA_LEDGER;
        names  = '{"slot", "length", "source", "position", "check"};
        bits   = '{0, 2, 5, 8, 14};
      end
      default: $fatal(1, "unknown queue %s", queue);
    endcase
    run_clean(1, 1'b0);
    foreach (names[index]) begin
      queue_case(target, names[index], bits[index], 1'b1, 1'b0);
      run_clean(1, 1'b0);
    end
    if (target == INJ_DMA_W_ORDER) begin
      queue_case(target, "dropped burst", 3, 1'b1, 1'b1);
      run_clean(1, 1'b0);
    end
    if (target == INJ_DMA_B_ORDER || target == INJ_DMA_LEDGER) begin
      record_entry_case(target);
      run_clean(1, 1'b0);
    end
    // Count a corrected ledger entry in the frame that its corrected slot names
    if (target == INJ_DMA_LEDGER) begin
      queue_case(target, "slot", 0, 1'b0, 1'b0);
      run_clean(1, 1'b0);
    end
    queue_case(target, "any", $urandom_range(code_width(target) - 1), 1'b0, 1'b0);
    run_clean(2, 1'b0);
    check_memory();
    check_one_done();
  endtask

  // Exactly one done for every frame granted
  task automatic check_one_done();
    repeat (40) @(negedge clk);
    if (records_done != frame_number) begin
      $error("%0d done pulses for %0d frames", records_done, frame_number);
      errors_seen++;
    end
  endtask

  // Drive one plane of a frame on its own, so that one FIFO can fill while
  // the other plane is still taking beats
  task automatic stream_plane(input frame_t info, input logic chroma_plane);
    for (
        int unsigned row = chroma_plane ? 1 : 0; row < info.height; row += chroma_plane ? 2 : 1
    ) begin
      for (int unsigned pair = 0; pair < info.width / 2; pair++) begin
        if (abort_seen.exists(TAG_W'(info.number))) return;
        @(negedge clk);
        if (chroma_plane) begin
          uv_in.valid = 1'b1;
          uv_in.sof = (row == 1) && (pair == 0);
          uv_in.eol = (pair == info.width / 2 - 1);
          uv_in.data = {
            sample_at(info.number, 1, row, 2 * pair + 1), sample_at(info.number, 1, row, 2 * pair)
          };
          do @(posedge clk); while (!uv_in.ready);
          @(negedge clk);
          uv_in.valid = 1'b0;
        end else begin
          y_in.valid = 1'b1;
          y_in.sof = (row == 0) && (pair == 0);
          y_in.eol = (pair == info.width / 2 - 1);
          y_in.data = {
            sample_at(info.number, 0, row, 2 * pair + 1), sample_at(info.number, 0, row, 2 * pair)
          };
          do @(posedge clk); while (!y_in.ready);
          @(negedge clk);
          y_in.valid = 1'b0;
        end
      end
    end
  endtask

  // Wait for a condition of the DMA with a limit, and report it
  task automatic wait_for(input string what, ref logic reached);
    int unsigned waited;
    waited = 0;
    while (!reached && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!reached) begin
      $error("%s not reached", what);
      errors_seen++;
    end else begin
      $display("[%0d] %s", cycle, what);
    end
  endtask

  logic y_fifo_full;
  logic uv_fifo_full;
  logic stats_fifo_full;
  logic y_queue_full;
  logic uv_queue_full;
  logic order_queue_full;
  logic all_outstanding;

  assign y_fifo_full = u_dma.data_count[0] == DMA_FIFO_COUNT_W'(DMA_FIFO_DEPTH);
  assign uv_fifo_full = u_dma.data_count[1] == DMA_FIFO_COUNT_W'(DMA_FIFO_DEPTH);
  assign stats_fifo_full = u_dma.data_count[2] == DMA_FIFO_COUNT_W'(32);
  assign y_queue_full = u_dma.u_y.burst_full;
  assign uv_queue_full = u_dma.u_uv.burst_full;
  assign order_queue_full = u_dma.order_full;
  assign all_outstanding = u_dma.outstanding == 5'(DMA_MAX_OUTSTANDING);

  // Fill every FIFO and queue of the DMA with the bus stalled
  task automatic run_fill();
    frame_t info;
    stats_percent = 100;
    run_clean(1, 1'b0);

    // Both plane FIFOs, with 128-byte rows from a page start and the planes streamed apart
    info = make_frame(frame_number, 128, 80, FMT_NV12, 0);
    info.y_base = 64'h1_0000_0000 + 64'h0010_0000 * frame_number;
    info.uv_base = 64'h2_0000_0000 + 64'h0010_0000 * frame_number;
    info.stats = 1'b1;
    bus_stalled = 1'b1;
    grant_frame(info);
    fork
      stream_plane(info, 1'b0);
      stream_plane(info, 1'b1);
      begin
        wait_for("Y FIFO full", y_fifo_full);
        wait_for("UV FIFO full", uv_fifo_full);
        hold_b = 1'b1;
        bus_stalled = 1'b0;
        wait_for("16 bursts outstanding", all_outstanding);
        hold_b = 1'b0;
      end
    join
    push_status(info.number, 1'b0);
    while (!u_dma.stats_busy) @(negedge clk);
    bus_stalled = 1'b1;
    wait_for("statistics FIFO full", stats_fifo_full);
    bus_stalled = 1'b0;
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b0, 1'b0);

    // Both burst queues, with two chroma bursts a row across a page end,
    // then the W order queue with the frame's bursts dropped behind a held burst
    info = make_frame(frame_number, 64, 80, FMT_NV12, 0);
    info.uv_stride = 4096;
    info.uv_base = 64'h2_0000_0000 + 64'h0010_0000 * frame_number + 4096 - 16;
    bus_stalled = 1'b1;
    grant_frame(info);
    fork
      stream_plane(info, 1'b0);
      stream_plane(info, 1'b1);
      begin
        wait_for("chroma burst queue full", uv_queue_full);
        wait_for("luma burst queue full", y_queue_full);
        send_abort(TAG_W'(info.number));
        wait_for("W order queue full", order_queue_full);
        bus_stalled = 1'b0;
      end
    join
    push_status(info.number, 1'b1);
    frame_number++;
    wait_records(frame_number);
    check_frame(info.number, 1'b1, 1'b0);
    run_clean(2, 1'b0);
    check_memory();
    check_one_done();
  endtask

  // Frame that writes one of the two fixed base sets by the parity of its number
  function automatic frame_t alternate_frame(input int unsigned number, input logic alternate);
    frame_t info;
    logic   second;
    info = make_frame(
        number,
        64 + 32 * $urandom_range(
            3
        ),
        8 + 2 * $urandom_range(
            4
        ),
        format_e'($urandom_range(
            1
        )),
        $urandom_range(
            20)
    );
    info.alternate = alternate;
    if (alternate) begin
      second = info.number[0];
      info.y_base = second ? Y_SET1 : Y_SET0;
      info.uv_base = second ? UV_SET1 : UV_SET0;
      info.other_y_base = second ? Y_SET0 : Y_SET1;
      info.other_uv_base = second ? UV_SET0 : UV_SET1;
    end
    return info;
  endfunction

  // Compare the bytes of one frame with memory before a later frame can overwrite them
  task automatic check_frame_bytes(input int unsigned number);
    int unsigned mismatches;
    mismatches = 0;
    foreach (frame_expected[number][addr]) begin
      if (!memory.exists(addr) || memory[addr] !== frame_expected[number][addr]) mismatches++;
    end
    if (mismatches != 0) begin
      $error("frame %0d: %0d bytes differ in its own base set", number, mismatches);
      errors_seen++;
    end
  endtask

  // Check the counts and CRCs shown for a frame whose record has been answered
  task automatic check_shown(input int unsigned number, input int unsigned y_rows,
                             input int unsigned uv_rows, input logic crc_known);
    if (shown_frame != int'(number)) begin
      $error("frame %0d expected as the reference, frame %0d shown", number, shown_frame);
      errors_seen++;
    end
    if (tnr.y_rows_ok !== HEIGHT_W'(y_rows) || tnr.uv_rows_ok !== HEIGHT_W'(uv_rows)) begin
      $error("frame %0d: rows %0d %0d answered, expected %0d %0d", number, tnr.y_rows_ok,
             tnr.uv_rows_ok, y_rows, uv_rows);
      errors_seen++;
    end
    if (crc_known && (tnr.crc_y !== crc32(
            y_bytes[number]
        ) || tnr.crc_uv !== crc32(
            uv_bytes[number]
        ))) begin
      $error("frame %0d: kept CRCs %h %h, expected %h %h", number, tnr.crc_y, tnr.crc_uv, crc32(
             y_bytes[number]), crc32(uv_bytes[number]));
      errors_seen++;
    end
    $display("[%0d] frame %0d shown: %0d luma and %0d chroma rows answered", cycle, number,
             tnr.y_rows_ok, tnr.uv_rows_ok);
  endtask

  // Frames back to back in both base sets, with alternation on, off and on again
  task automatic run_alternate();
    logic alternate;
    int unsigned first;
    first = frame_number;
    for (int unsigned index = 0; index < 14; index++) begin
      frame_t info;
      alternate = !(index >= 6 && index < 10);
      info = alternate_frame(frame_number, alternate);
      info.stats = chance(30);
      grant_frame(info);
      stream_frame(info, info.height, 1'b0);
      push_status(info.number, 1'b0);
      $display("[%0d] frame %0d: %0dx%0d %s, alternation %s, set %0d", cycle, info.number,
               info.width, info.height, info.format == FMT_P010 ? "P010" : "NV12",
               alternate ? "on" : "off", alternate && info.number[0]);
      frame_number++;

      // The previous frame is the reference until the next take
      if (info.number > first) begin
        wait_records(info.number);
        check_frame_bytes(info.number - 1);
        check_frame(info.number - 1, 1'b0, 1'b0);
        check_shown(info.number - 1, frames[info.number-1].height, frames[info.number-1].height / 2,
                    1'b1);
      end
    end
    wait_records(frame_number);
    check_frame_bytes(frame_number - 1);
    check_frame(frame_number - 1, 1'b0, 1'b0);
    check_memory();
    if (takes_while_answering == 0) begin
      $error("no descriptor taken while the reference frame was still being answered");
      errors_seen++;
    end
  endtask

  // Error responses inside a plane, each followed by a clean frame, with
  // clean frames back to back between them
  task automatic error_frame(input logic chroma_plane, input int unsigned row,
                             input logic first_burst, input logic [1:0] resp);
    frame_t info;
    frame_t next;
    longint unsigned base;
    longint unsigned stride;
    int unsigned row_bytes;
    info = make_frame(
        frame_number,
        64 + 32 * $urandom_range(
            3
        ),
        16,
        format_e'($urandom_range(
            1
        )),
        $urandom_range(
            20)
    );
    base = chroma_plane ? info.uv_base : info.y_base;
    stride = chroma_plane ? info.uv_stride : info.y_stride;
    row_bytes = row_bytes_of(info);
    base += row * stride;

    // End of the row's first burst, or of its last
    if (first_burst) begin
      error_end = base + 256;
      if (((base | 4095) + 1) < error_end) error_end = (base | 4095) + 1;
      if (base + row_bytes < error_end) error_end = base + row_bytes;
    end else begin
      error_end = base + row_bytes;
    end
    error_resp = resp;
    grant_frame(info);
    stream_until_abort(info);
    wait_records(frame_number + 1);
    error_end = 0;
    check_frame(info.number, 1'b1, 1'b1);
    bus_error_seen.delete();
    frame_number++;

    // Show the failed frame: the plane stops at the row with the error
    next = make_frame(
        frame_number,
        64 + 32 * $urandom_range(
            3
        ),
        16,
        format_e'($urandom_range(
            1
        )),
        $urandom_range(
            20)
    );
    grant_frame(next);
    @(negedge clk);
    if (chroma_plane) begin
      if (tnr.uv_rows_ok !== HEIGHT_W'(row)) begin
        $error("frame %0d: %0d chroma rows answered, expected %0d", info.number, tnr.uv_rows_ok,
               row);
        errors_seen++;
      end
    end else if (tnr.y_rows_ok !== HEIGHT_W'(row)) begin
      $error("frame %0d: %0d luma rows answered, expected %0d", info.number, tnr.y_rows_ok, row);
      errors_seen++;
    end
    $display("[%0d] frame %0d: %s on the %s burst of %s row %0d, %0d luma and %0d chroma rows",
             cycle, info.number, resp == 2'b10 ? "SLVERR" : "DECERR",
             first_burst ? "first" : "last", chroma_plane ? "chroma" : "luma", row, tnr.y_rows_ok,
             tnr.uv_rows_ok);
    stream_frame(next, next.height, 1'b0);
    push_status(next.number, 1'b0);
    frame_number++;
    wait_records(frame_number);
    check_frame(next.number, 1'b0, 1'b0);
  endtask

  task automatic run_rows();
    stats_percent = 30;
    run_clean(3, 1'b0);
    error_frame(1'b0, 5, 1'b0, 2'b10);
    run_clean(2, 1'b0);
    error_frame(1'b1, 3, 1'b0, 2'b11);

    // Move the failed frames to the other slot
    run_clean(1, 1'b0);
    error_frame(1'b0, 0, 1'b1, 2'b11);
    error_frame(1'b1, 0, 1'b1, 2'b10);
    error_frame(1'b0, 15, 1'b0, 2'b10);
    run_clean(1, 1'b0);
    error_frame(1'b1, 7, 1'b0, 2'b11);
    error_frame(1'b0, 9, 1'b1, 2'b10);
    run_clean(3, 1'b0);
    check_memory();
    if (takes_while_answering == 0) begin
      $error("no descriptor taken while the reference frame was still being answered");
      errors_seen++;
    end
    if (error_holds < 7) begin
      $error("%0d counts held by an error response, 7 expected", error_holds);
      errors_seen++;
    end
  endtask

  // Reference and read error bits of the status, with aborts for read errors
  task automatic run_record_bits();
    stats_percent = 30;
    for (int unsigned index = 0; index < 12; index++) begin
      frame_t info;
      int unsigned stop_row;
      info = make_frame(
          frame_number,
          64 + 32 * $urandom_range(
              3
          ),
          8 + 2 * $urandom_range(
              4
          ),
          format_e'($urandom_range(
              1
          )),
          $urandom_range(
              20)
      );
      info.stats = chance(stats_percent);
      info.ref_used = index[0];
      info.ref_failed = index[1] && index[0];
      info.read_error = (index % 3 == 2);
      stop_row = info.read_error ? $urandom_range(info.height - 1) : info.height;
      grant_frame(info);
      stream_frame(info, stop_row, 1'b0);
      if (info.read_error) begin
        @(negedge clk);
        y_in.valid  = 1'b0;
        uv_in.valid = 1'b0;
        send_abort(TAG_W'(info.number));
      end
      push_status(info.number, info.read_error);
      frame_number++;
      wait_records(frame_number);
      check_frame(info.number, info.read_error, 1'b0);
      $display("[%0d] frame %0d: reference used %0d, failed %0d, read error %0d", cycle,
               info.number, info.ref_used, info.ref_failed, info.read_error);
    end
    run_clean(2, 1'b0);
    check_memory();
  endtask

endmodule
