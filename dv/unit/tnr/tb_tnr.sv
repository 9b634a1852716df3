// Noise filter unit testbench

`timescale 1ns / 1ps

module tb_tnr;
  import klt_pkg::*;
  import klt_tb_pkg::next_random;
  import klt_tb_pkg::chance;
  import klt_tb_pkg::seed_state;
  import klt_tb_axi_read_pkg::*;

  localparam int unsigned MAX_Y_BEATS = 8192;
  localparam int unsigned MAX_UV_BEATS = 4096;
  localparam int unsigned MAX_CASES = 32;
  localparam int unsigned BEAT_BYTES = 16;
  localparam logic [19:0] WINDOW = 20'hA5A5A;

  // Frame actions of the vector files
  localparam int RUN = 0;
  localparam int FLUSH = 1;
  localparam int SINGLE = 2;
  localparam int DOUBLE = 3;
  localparam int BUS_FAULT = 4;

  // Bus faults the memory makes on one burst of a frame
  localparam int BUS_SLVERR = 1;
  localparam int BUS_DECERR = 2;
  localparam int BUS_WITHHOLD = 3;
  localparam int BUS_EARLY_LAST = 4;

  // Words of the case and frame files
  localparam int C_WIDTH = 0;
  localparam int C_HEIGHT = 1;
  localparam int C_FORMAT = 2;
  localparam int C_Y_STRIDE = 3;
  localparam int C_UV_STRIDE = 4;
  localparam int C_RESP_LIMIT = 5;
  localparam int C_ENABLE = 6;
  localparam int C_CHROMA = 7;
  localparam int C_SHIFT = 8;
  localparam int C_LUMA_TABLE = 9;
  localparam int C_CHROMA_TABLE = 26;
  localparam int C_FRAMES = 43;
  localparam int F_ACTION = 0;
  localparam int F_USE_REF = 1;
  localparam int F_Y_BASE = 2;
  localparam int F_UV_BASE = 3;
  localparam int F_CRC_Y = 4;
  localparam int F_CRC_UV = 5;
  localparam int F_REF_FAIL = 6;
  localparam int F_TARGET = 7;
  localparam int F_BIT = 8;
  localparam int F_HELD = 9;
  localparam int F_BUS_FAULT = 10;
  localparam int F_BUS_BURST = 11;
  localparam int F_FLUSH_AT = 12;

  typedef struct packed {
    logic sof;
    logic eol;
    logic [2*YUV_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic [11:0] row;
    logic [39:0] addr;
    logic [4:0]  beats;
  } plan_t;

  logic clk;
  logic rst;
  geom_cfg_t geom;
  tnr_cfg_t cfg;
  format_e format;
  logic [15:0] y_stride;
  logic [15:0] uv_stride;
  logic [15:0] resp_limit;
  inj_req_t inj;
  logic inj_done;

  klt_frame_if frame ();
  klt_tnr_if link ();
  klt_pix_if #(.LANE_W(YUV_W)) y_in ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_in ();
  klt_pix_if #(.LANE_W(YUV_W)) y_out ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_out ();
  klt_fault_if fault ();

  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Write channel of the memory, idle
  logic awready;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;

  klt_tnr u_dut (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .cfg          (cfg),
      .format       (format),
      .y_stride     (y_stride),
      .uv_stride    (uv_stride),
      .resp_limit   (resp_limit),
      .frame        (frame),
      .link         (link),
      .y_in         (y_in),
      .uv_in        (uv_in),
      .y_out        (y_out),
      .uv_out       (uv_out),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
  );

  klt_tb_injection u_injection (
      .clk    (clk),
      .rst    (rst),
      .done   (inj_done),
      .request(inj)
  );

  klt_tb_axi_mem #(
      .RESET_LAG(0)
  ) u_memory (
      .clk    (clk),
      .rst_n  (!rst),
      .awid   (4'd0),
      .awaddr (40'd0),
      .awlen  (8'd0),
      .awsize (3'd0),
      .awburst(2'd0),
      .awcache(4'd0),
      .awprot (3'd0),
      .awvalid(1'b0),
      .awready(awready),
      .wdata  (128'd0),
      .wstrb  (16'd0),
      .wlast  (1'b0),
      .wvalid (1'b0),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (1'b0),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  // Knobs
  string vectors;
  int seed;
  int first_case;
  int case_limit;
  int watchdog;
  int ready_percent;
  int gap_percent;
  int ar_drop_percent;
  int r_drop_percent;
  int latency;
  int jitter;
  int exokay_percent;
  int flip_bit;
  int bus_fault;
  int bus_burst;
  longint bus_event;
  longint ar_shown;
  longint flush_at = -1;
  logic [1:0][39:0] flushed_heads;
  longint last_rvalid;
  bit quiet_pending;

  // Vectors of the loaded case and frame
  logic [63:0] case_words[64];
  logic [63:0] frame_words[16];
  logic [31:0] case_count[1];
  logic [2*YUV_W-1:0] y_stim[MAX_Y_BEATS];
  logic [2*YUV_W-1:0] uv_stim[MAX_UV_BEATS];
  logic [2*YUV_W-1:0] y_resp[MAX_Y_BEATS];
  logic [2*YUV_W-1:0] uv_resp[MAX_UV_BEATS];
  int width;
  int height;
  int row_beats;
  int y_beats;
  int uv_beats;
  int row_size;

  // Expected traffic
  beat_t y_expect[$];
  beat_t uv_expect[$];
  plan_t y_plan[$];
  plan_t uv_plan[$];
  bit compare_enable;
  int frame_id;

  // Counts
  longint cycles = 0;
  int errors;
  int y_seen;
  int uv_seen;
  int fault_count[FAULT_W];
  int corrected;
  int ref_done_count;
  logic ref_fail_seen;
  int bursts_seen;
  int y_taken;
  longint y_taken_at[MAX_Y_BEATS];
  longint last_out;
  bit timing_checks;
  bit stop_drive;
  bit drive_done;
  bit filtered;
  bit started;
  bit reset_pass;
  bit flush_start;

  logic [31:0] drive_state;
  logic [31:0] sink_state;
  logic [31:0] rows_state;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycles, message);
  endfunction

  function automatic int draw(inout logic [31:0] state, input int range);
    return int'(next_random(state) % range);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stop a hung run
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog) begin
      $display(
          "watchdog: %0d luma and %0d chroma beats expected, %0d bursts planned, %0d outstanding",
          y_expect.size(), uv_expect.size(), y_plan.size() + uv_plan.size(), u_memory.pending());
      $fatal(1, "watchdog: no end after %0d cycles", watchdog);
    end
  end

  // Count fault reports and the reference outcome
  always @(posedge clk) begin
    if (!rst) begin
      for (int index = 0; index < FAULT_W; index++)
      fault_count[index] += int'(fault.fault[index] === 1'b1);
      corrected += int'(fault.corrected);
      if (link.read_error !== (fault.fault[FLT_BUS_ERROR] || fault.fault[FLT_BUS_TIMEOUT]))
        fail($sformatf(
             "read_error %b beside BUS_ERROR %b and BUS_TIMEOUT %b",
             link.read_error,
             fault.fault[FLT_BUS_ERROR],
             fault.fault[FLT_BUS_TIMEOUT]
             ));
      if (link.ref_done === 1'b1) begin
        ref_done_count++;
        ref_fail_seen = link.ref_fail;
      end
    end
  end

  // Random output backpressure
  always @(posedge clk) begin
    y_out.ready  <= chance(sink_state, ready_percent);
    uv_out.ready <= chance(sink_state, ready_percent);
  end

  function automatic void compare(input string plane, input beat_t want, input beat_t got,
                                  input int index);
    if (want !== got) begin
      fail($sformatf(
           "%s beat %0d: got %h sof %b eol %b, expected %h sof %b eol %b",
           plane,
           index,
           got.data,
           got.sof,
           got.eol,
           want.data,
           want.sof,
           want.eol
           ));
    end
  endfunction

  // Note the cycle at which each input beat is taken
  always @(posedge clk) begin
    if (!rst && y_in.valid && y_in.ready) begin
      y_taken_at[y_taken] = cycles;
      y_taken++;
    end
  end

  // Check the pass-through delay when nothing stalls the output
  always @(posedge clk) begin
    if (!rst && timing_checks && !filtered && y_out.valid && y_out.ready && y_seen < y_taken
        && cycles - y_taken_at[y_seen] > 3) begin
      fail($sformatf(
           "luma beat %0d passed through %0d cycles after its input",
           y_seen + 1,
           cycles - y_taken_at[y_seen]
           ));
    end
  end

  // Compare every output beat
  always @(posedge clk) begin
    if (!rst && y_out.valid && y_out.ready) begin
      y_seen++;
      last_out = cycles;
      if (compare_enable) begin
        if (y_expect.size() == 0) fail($sformatf("unexpected luma beat %h", y_out.data));
        else compare("luma", y_expect.pop_front(), {y_out.sof, y_out.eol, y_out.data}, y_seen);
      end
    end
    if (!rst && uv_out.valid && uv_out.ready) begin
      uv_seen++;
      if (compare_enable) begin
        if (uv_expect.size() == 0) fail($sformatf("unexpected chroma beat %h", uv_out.data));
        else
          compare("chroma", uv_expect.pop_front(), {uv_out.sof, uv_out.eol, uv_out.data}, uv_seen);
      end
    end
  end

  // Check the read port in reset and out of it
  always @(posedge clk) begin
    if (rst) begin
      if (cycles > 2 && (arvalid !== 1'b0 || rready !== 1'b0))
        fail($sformatf("arvalid %b, rready %b in reset", arvalid, rready));
    end else if (rready !== 1'b1) begin
      fail("rready low out of reset");
    end
  end

  // Check that no address is shown before the first start
  always @(posedge clk) begin
    if (!rst && !started && arvalid !== 1'b0)
      fail($sformatf("ARVALID %b before the first start", arvalid));
  end

  // Find the planned burst that an address belongs to
  function automatic int plane_of(input logic [39:0] addr);
    if (y_plan.size() != 0 && y_plan[0].addr == addr) return 0;
    if (uv_plan.size() != 0 && uv_plan[0].addr == addr) return 1;
    return -1;
  endfunction

  // Check one accepted address against the plan. The memory checks the port rules.
  function automatic void accept_address();
    int plane;
    plan_t head;
    bursts_seen++;
    if (araddr[39:20] !== WINDOW) fail($sformatf("ARADDR %h outside the reference window", araddr));
    plane = plane_of(araddr);
    if (plane < 0 && ar_shown <= flush_at && (araddr == flushed_heads[0] || araddr == flushed_heads[1])) begin
      // Shown before the flush, so the address had to be held until taken
      $display("  burst at %h shown from cycle %0d taken after the flush at cycle %0d", araddr,
               ar_shown, flush_at);
    end else if (plane < 0) begin
      fail($sformatf(
           "unplanned burst at %h of %0d beats, shown from cycle %0d (next luma %h, next chroma %h)",
           araddr,
           arlen + 1,
           ar_shown,
           y_plan.size() ? y_plan[0].addr : 40'h0,
           uv_plan.size() ? uv_plan[0].addr : 40'h0
           ));
    end else begin
      head = (plane == 0) ? y_plan.pop_front() : uv_plan.pop_front();
      if (int'(arlen) + 1 != int'(head.beats))
        fail($sformatf(
             "%s row %0d burst at %h: %0d beats, expected %0d",
             plane ? "chroma" : "luma",
             head.row,
             araddr,
             arlen + 1,
             head.beats
             ));
    end
    if (quiet_pending) begin
      $display("  first burst %0d cycles after the last beat", ar_shown - last_rvalid);
      if (ar_shown - last_rvalid < longint'(resp_limit) - 1)
        fail($sformatf(
             "burst shown %0d cycles after the last beat, inside the quiet wait of %0d",
             ar_shown - last_rvalid,
             resp_limit
             ));
      quiet_pending = 1'b0;
    end
    if (bus_event >= 0 && ar_shown > bus_event + 1)
      fail($sformatf(
           "burst at %h shown at cycle %0d, after the bus fault at cycle %0d",
           araddr,
           ar_shown,
           bus_event
           ));
  endfunction

  // Check that no burst of an earlier frame is outstanding when a new one is taken, once the memory has queued it
  int unsigned memory_bursts = 0;
  always @(negedge clk) begin
    if (u_memory.ar_count != memory_bursts) begin
      memory_bursts = u_memory.ar_count;
      foreach (u_memory.burst_q[index]) begin
        if (u_memory.burst_q[index].tag != u_memory.tag) begin
          fail($sformatf(
               "burst at %h taken while the burst at %h of an earlier frame is outstanding",
               u_memory.burst_q[$].addr,
               u_memory.burst_q[index].addr
               ));
          break;
        end
      end
    end
  end

  // Watch the read port: each address held until taken and planned, each beat in its burst
  logic held_arvalid;
  logic [52:0] held_ar;
  int beat_index;
  always @(posedge clk) begin
    if (rst) begin
      held_arvalid <= 1'b0;
      beat_index = 0;
    end else begin
      if (held_arvalid && (arvalid !== 1'b1 || {araddr, arlen, arsize, arburst} !== held_ar))
        fail("address channel changed before ARREADY");
      held_arvalid <= arvalid && !arready;
      if (arvalid === 1'b1 && !held_arvalid) ar_shown = cycles;
      held_ar <= {araddr, arlen, arsize, arburst};
      if (arvalid === 1'b1) begin
        int plane;
        plane = plane_of(araddr);
        if (plane == 0 && int'(y_plan[0].row) >= int'(link.y_rows_ok))
          fail($sformatf(
               "luma row %0d requested with %0d rows answered", y_plan[0].row, link.y_rows_ok));
        if (plane == 1 && int'(uv_plan[0].row) >= int'(link.uv_rows_ok))
          fail($sformatf(
               "chroma row %0d requested with %0d rows answered", uv_plan[0].row, link.uv_rows_ok));
        if (arready) accept_address();
      end

      // Note the first beat that shows an error response or a misplaced rlast
      if (rvalid) last_rvalid = cycles;
      if (rvalid && rready && u_memory.burst_q.size() != 0) begin
        if (bus_event < 0 && (rresp[1] || rlast !== (beat_index == u_memory.burst_q[0].beats - 1)))
          bus_event = cycles;
        beat_index = rlast ? 0 : beat_index + 1;
      end
    end
  end

  // Plan the bursts of one plane, cut at 16 beats, 4 KB and the row end
  function automatic void plan_plane(input logic [39:0] base, input int stride, input int rows,
                                     input bit uv);
    for (int row = 0; row < rows; row++) begin
      logic [39:0] addr;
      logic [39:0] stop;
      logic [39:0] finish;
      addr   = base + 40'(row * stride);
      finish = addr + 40'(row_size);
      while (addr < finish) begin
        stop = {addr[39:12] + 28'd1, 12'd0};
        if (stop > finish) stop = finish;
        if (stop > addr + 40'(16 * BEAT_BYTES)) stop = addr + 40'(16 * BEAT_BYTES);
        if (uv)
          uv_plan.push_back('{row: 12'(row), addr: addr, beats: 5'((stop - addr) / BEAT_BYTES)});
        else
          y_plan.push_back('{row: 12'(row), addr: addr, beats: 5'((stop - addr) / BEAT_BYTES)});
        addr = stop;
      end
    end
  endfunction

  // Present a luma beat with its chroma beat on odd rows, each held until taken
  task automatic drive(int first, int last);
    for (int index = first; index < last; index++) begin
      int row;
      int column;
      bit y_taken;
      bit uv_taken;
      if (stop_drive) break;
      row = index / row_beats;
      column = index % row_beats;
      if (column == 0 && index != 0) repeat (3 + draw(drive_state, 6)) @(posedge clk);
      while (draw(drive_state, 100) < gap_percent) @(posedge clk);
      @(negedge clk);
      y_in.valid = 1'b1;
      y_in.sof   = (index == 0);
      y_in.eol   = (column == row_beats - 1);
      y_in.data  = y_stim[index];
      if (row % 2 == 1) begin
        uv_in.valid = 1'b1;
        uv_in.sof   = (row == 1 && column == 0);
        uv_in.eol   = (column == row_beats - 1);
        uv_in.data  = uv_stim[(row/2)*row_beats+column];
      end
      forever begin
        y_taken  = y_in.valid && y_in.ready;
        uv_taken = uv_in.valid && uv_in.ready;
        @(posedge clk);
        #1;
        if (y_taken) y_in.valid = 1'b0;
        if (uv_taken) uv_in.valid = 1'b0;
        if (!y_in.valid && !uv_in.valid) break;
        @(negedge clk);
      end
    end
  endtask

  // Drive the frame until a fault bit rises, then present no further beat.
  // The beat on the inputs stays until the flush, as the colour unit holds it.
  task automatic drive_until(int fault_bit);
    drive_done = 1'b0;
    stop_drive = 1'b0;
    fork
      begin
        drive(0, y_beats);
        drive_done = 1'b1;
      end
    join_none
    while (!drive_done && fault.fault[fault_bit] !== 1'b1) @(posedge clk);
    stop_drive = 1'b1;
  endtask

  // Release the reference rows one by one, chroma rows with every second luma row
  // Keep each plane's CRC wrong until its last row is counted, as the DMA may.
  task automatic release_rows(int generation, logic [31:0] crc_y, logic [31:0] crc_uv);
    for (int row = 1; row <= height; row++) begin
      repeat (20 + draw(rows_state, 150)) @(negedge clk);
      if (generation != frame_id) break;
      link.y_rows_ok = HEIGHT_W'(row);
      link.uv_rows_ok = HEIGHT_W'(row / 2);
      link.crc_y = (row == height) ? crc_y : next_random(rows_state);
      link.crc_uv = (row / 2 == height / 2) ? crc_uv : next_random(rows_state);
    end
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    $display("  flush from cycle %0d", cycles);
    frame.flush = 1'b1;
    flush_at = cycles;
    flushed_heads[0] = y_plan.size() ? y_plan[0].addr : '1;
    flushed_heads[1] = uv_plan.size() ? uv_plan[0].addr : '1;
    @(negedge clk);
    frame.flush = 1'b0;
    y_in.valid  = 1'b0;
    uv_in.valid = 1'b0;
    y_expect.delete();
    uv_expect.delete();
    y_plan.delete();
    uv_plan.delete();
  endtask

  // Wait for every expected beat, an idle unit and a quiet bus
  task automatic wait_done(bit want_ref_done);
    int still;
    still = 0;
    while (still < 20) begin
      @(posedge clk);
      if (frame.idle === 1'b1 && y_expect.size() == 0 && uv_expect.size() == 0 && u_memory.pending() == 0
          && !y_out.valid && !uv_out.valid && (!want_ref_done || ref_done_count != 0))
        still++;
      else still = 0;
    end
  endtask

  task automatic load_case(int index, bit report);
    string base;
    base = $sformatf("%s/case%0d", vectors, index);
    $readmemh({base, ".cfg"}, case_words);
    width = int'(case_words[C_WIDTH]);
    height = int'(case_words[C_HEIGHT]);
    row_beats = width / 2;
    y_beats = row_beats * height;
    uv_beats = row_beats * height / 2;
    format = format_e'(case_words[C_FORMAT][0]);
    row_size = (format == FMT_P010) ? 2 * width : width;
    geom.width = WIDTH_W'(width);
    geom.height = HEIGHT_W'(height);
    geom.bayer = BAYER_RGGB;
    y_stride = 16'(case_words[C_Y_STRIDE]);
    uv_stride = 16'(case_words[C_UV_STRIDE]);
    resp_limit = 16'(case_words[C_RESP_LIMIT]);
    cfg.enable = case_words[C_ENABLE][0];
    cfg.chroma_enable = case_words[C_CHROMA][0];
    cfg.shift = TNR_SHIFT_W'(case_words[C_SHIFT]);
    for (int entry = 0; entry < TNR_ENTRIES; entry++) begin
      cfg.luma_table[entry]   = TNR_K_W'(case_words[C_LUMA_TABLE+entry]);
      cfg.chroma_table[entry] = TNR_K_W'(case_words[C_CHROMA_TABLE+entry]);
    end
    if (y_beats > MAX_Y_BEATS)
      $fatal(1, "case %0d: %0d luma beats, more than %0d", index, y_beats, MAX_Y_BEATS);
    if (report)
      $display(
          "case %0d: %0dx%0d %s, shift %0d, enable %b, chroma %b, %0d frames, cycle %0d",
          index,
          width,
          height,
          format.name(),
          cfg.shift,
          cfg.enable,
          cfg.chroma_enable,
          case_words[C_FRAMES],
          cycles
      );
  endtask

  // Load a frame's pixels and expected beats, and its reference planes
  task automatic load_frame(int index, int count);
    string base;
    base = $sformatf("%s/case%0d_f%0d", vectors, index, count);
    $readmemh({base, ".txt"}, frame_words);
    $readmemh({base, ".yin"}, y_stim, 0, y_beats - 1);
    $readmemh({base, ".uvin"}, uv_stim, 0, uv_beats - 1);
    $readmemh({base, ".yout"}, y_resp, 0, y_beats - 1);
    $readmemh({base, ".uvout"}, uv_resp, 0, uv_beats - 1);
    if (frame_words[F_USE_REF][0]) begin
      u_memory.clear();
      if (u_memory.load({base, ".mem"}) <= 0) $fatal(1, "no reference beats in %s.mem", base);
    end
  endtask

  // Expect the model's output beats, or the input beats of a frame passed through
  function automatic void expect_frame(input bit passed);
    for (int index = 0; index < y_beats; index++)
    y_expect.push_back('{sof: index == 0, eol: index % row_beats == row_beats - 1,
                       data: passed ? y_stim[index] : y_resp[index]});
    for (int index = 0; index < uv_beats; index++)
    uv_expect.push_back('{sof: index == 0, eol: index % row_beats == row_beats - 1,
                        data: passed ? uv_stim[index] : uv_resp[index]});
  endfunction

  task automatic start_frame(bit use_ref, bit held);
    frame_id++;
    bus_event = -1;
    u_memory.release_hung = 1'b0;
    u_memory.tag = frame_id;
    if (bus_fault != 0)
      u_memory.misbehave_burst(u_memory.reads_since_reset + bus_burst, oddity(bus_fault));
    for (int index = 0; index < FAULT_W; index++) fault_count[index] = 0;
    corrected = 0;
    ref_done_count = 0;
    ref_fail_seen = 1'b0;
    @(negedge clk);
    started = 1'b1;
    link.start = 1'b1;
    link.use_ref = use_ref;
    link.y_base = frame_words[F_Y_BASE][AXI_ADDR_W-1:0];
    link.uv_base = frame_words[F_UV_BASE][AXI_ADDR_W-1:0];
    link.crc_y = held ? next_random(rows_state) : frame_words[F_CRC_Y][31:0];
    link.crc_uv = held ? next_random(rows_state) : frame_words[F_CRC_UV][31:0];
    link.y_rows_ok = held ? '0 : HEIGHT_W'(height);
    link.uv_rows_ok = held ? '0 : HEIGHT_W'(height / 2);
    if (use_ref) begin
      plan_plane(link.y_base, int'(y_stride), height, 1'b0);
      plan_plane(link.uv_base, int'(uv_stride), height / 2, 1'b1);
    end
    @(negedge clk);
    link.start = 1'b0;
  endtask

  // Misbehaviour of the memory for a bus fault of the vector files
  function automatic oddity_e oddity(input int kind);
    case (kind)
      BUS_SLVERR: return ODD_SLVERR;
      BUS_DECERR: return ODD_DECERR;
      BUS_WITHHOLD: return ODD_HANG;
      BUS_EARLY_LAST: return ODD_LAST_EARLY;
      default: return ODD_NONE;
    endcase
  endfunction

  function automatic string fault_list();
    string text;
    text = "";
    for (int index = 0; index < FAULT_W; index++)
    if (fault_count[index] != 0)
      text = {text, $sformatf(" bit %0d (%0d cycles)", index, fault_count[index])};
    return (text == "") ? " none" : text;
  endfunction

  // Faults other than the ones a frame may raise
  function automatic void check_faults(input string what, input logic [FAULT_W-1:0] allowed);
    for (int index = 0; index < FAULT_W; index++)
    if (fault_count[index] != 0 && !allowed[index])
      fail($sformatf("%s: fault bit %0d raised for %0d cycles", what, index, fault_count[index]));
  endfunction

  // Start the frame with its reference in the cycle of a flush, as a frame
  // abort in the cycle of the start does, then drive its beats. The frame
  // must read nothing and pass through.
  task automatic abort_at_start(int count);
    frame_id++;
    u_memory.tag = frame_id;
    for (int index = 0; index < FAULT_W; index++) fault_count[index] = 0;
    corrected = 0;
    ref_done_count = 0;
    ref_fail_seen = 1'b0;
    y_seen = 0;
    uv_seen = 0;
    y_taken = 0;
    filtered = 1'b0;
    @(negedge clk);
    $display("  frame %0d: start with a flush in cycle %0d", count, cycles);
    started = 1'b1;
    link.start = 1'b1;
    link.use_ref = 1'b1;
    link.y_base = frame_words[F_Y_BASE][AXI_ADDR_W-1:0];
    link.uv_base = frame_words[F_UV_BASE][AXI_ADDR_W-1:0];
    link.crc_y = frame_words[F_CRC_Y][31:0];
    link.crc_uv = frame_words[F_CRC_UV][31:0];
    link.y_rows_ok = HEIGHT_W'(height);
    link.uv_rows_ok = HEIGHT_W'(height / 2);
    frame.flush = 1'b1;
    flush_at = cycles;
    flushed_heads = '1;
    @(negedge clk);
    link.start  = 1'b0;
    frame.flush = 1'b0;

    // Check the frame passes through with no read
    expect_frame(1'b1);
    drive(0, y_beats);
    wait_done(1'b0);
    if (y_seen != y_beats || uv_seen != uv_beats)
      fail($sformatf(
           "start with a flush: %0d luma and %0d chroma beats out, expected %0d and %0d",
           y_seen,
           uv_seen,
           y_beats,
           uv_beats
           ));
    if (ref_done_count != 0) fail("start with a flush: ref_done");
    check_faults("start with a flush", '0);
    $display("  frame %0d: passed through after the start with a flush, cycle %0d", count, cycles);
  endtask

  task automatic run_frame(int index, int count);
    int action;
    bit use_ref;
    bit held;
    bit want_fail;
    string what;
    inj_target_e target;
    int bit_index;
    load_frame(index, count);
    action = int'(frame_words[F_ACTION]);
    use_ref = frame_words[F_USE_REF][0];
    held = frame_words[F_HELD][0];
    want_fail = frame_words[F_REF_FAIL][0];
    target = inj_target_e'(frame_words[F_TARGET][INJ_TARGET_W-1:0]);
    bit_index = int'(frame_words[F_BIT]);
    bus_fault = (action == BUS_FAULT) ? int'(frame_words[F_BUS_FAULT]) : 0;
    bus_burst = (action == BUS_FAULT) ? int'(frame_words[F_BUS_BURST]) : -1;
    if (flip_bit >= 0) bit_index = flip_bit;
    what = $sformatf("case %0d frame %0d", index, count);
    if (flush_start && use_ref) abort_at_start(count);
    y_seen = 0;
    uv_seen = 0;
    y_taken = 0;
    stop_drive = 1'b0;
    filtered = use_ref;
    compare_enable = (action != DOUBLE && action != BUS_FAULT);
    if (compare_enable) expect_frame(1'b0);
    if (action == SINGLE || action == DOUBLE) begin
      u_injection.restart();
      u_injection.arm(target, bit_index, action == DOUBLE);
    end
    start_frame(use_ref, held);
    $display("  frame %0d: %s%s%s, cycle %0d", count, use_ref ? "filtered" : "passed through",
             held ? ", rows held back" : "", want_fail ? ", CRC differs" : "", cycles);

    if (held) begin
      fork
        release_rows(frame_id, frame_words[F_CRC_Y][31:0], frame_words[F_CRC_UV][31:0]);
      join_none
    end

    case (action)
      RUN: begin
        drive(0, y_beats);
        wait_done(use_ref);
        if (timing_checks && use_ref && last_out - y_taken_at[y_beats-1] > row_beats + 16)
          fail($sformatf(
               "%s: last output %0d cycles after the last input, more than %0d",
               what,
               last_out - y_taken_at[y_beats-1],
               row_beats + 16
               ));
      end
      FLUSH: begin
        drive(0, y_beats * int'(frame_words[F_FLUSH_AT]) / 100);
        repeat (1 + draw(drive_state, 12)) @(posedge clk);
        $display("  frame %0d: flush after %0d of %0d luma beats out", count, y_seen, y_beats);
        pulse_flush();
        wait_done(1'b0);
      end
      SINGLE: begin
        drive(0, y_beats);
        wait_done(use_ref);
        u_injection.check($sformatf(
                          "%s: single flip of bit %0d in target %0d", what, bit_index, target), 1);
        $display("  frame %0d: single flip of bit %0d in target %0d, %0d corrected", count,
                 bit_index, target, corrected);
        if (corrected < 1 || corrected > ((target == INJ_TNR_ROWS) ? 3 : 1))
          fail($sformatf(
               "%s: %0d corrections after a single flip in target %0d", what, corrected, target));
      end
      DOUBLE: begin
        drive_until(FLT_ECC_DATA);
        repeat (3) @(posedge clk);
        $display(
            "  frame %0d: double flip of bit %0d in target %0d, ECC_DATA for %0d cycles, flush",
            count, bit_index, target, fault_count[FLT_ECC_DATA]);
        pulse_flush();
        wait (drive_done);
        u_injection.check($sformatf(
                          "%s: double flip of bit %0d in target %0d", what, bit_index, target), 1);
        if (fault_count[FLT_ECC_DATA] == 0)
          fail($sformatf("%s: no ECC_DATA after a double flip in target %0d", what, target));
        wait_done(1'b0);
        compare_enable = 1'b1;
      end
      BUS_FAULT: begin
        int fault_bit;
        fault_bit = (bus_fault == BUS_WITHHOLD) ? FLT_BUS_TIMEOUT
                  : (bus_fault == BUS_EARLY_LAST) ? FLT_READ_ORDER : FLT_BUS_ERROR;
        drive_until(fault_bit);
        if (bus_fault == BUS_WITHHOLD && bus_event < 0) bus_event = cycles;
        $display("  frame %0d: bus fault %0d on burst %0d, fault bit %0d at cycle %0d, flush",
                 count, bus_fault, bus_burst, fault_bit, cycles);
        // Answer the withheld burst late, so the quiet wait must drop its beats
        repeat (50) @(posedge clk);
        u_memory.release_hung = 1'b1;
        pulse_flush();
        wait (drive_done);
        wait_done(1'b0);
        compare_enable = 1'b1;
        if (fault_count[fault_bit] != 1)
          fail($sformatf(
               "%s: fault bit %0d raised for %0d cycles, expected once",
               what,
               fault_bit,
               fault_count[fault_bit]
               ));
        if (ref_done_count != 0) fail($sformatf("%s: ref_done after a bus fault", what));
        quiet_pending = (bus_fault == BUS_WITHHOLD || bus_fault == BUS_EARLY_LAST);
        check_faults(what, FAULT_W'(1) << fault_bit);
      end
      default: $fatal(1, "bad frame action %0d", action);
    endcase

    // Reference outcome and faults of the frame
    if (action == RUN || action == SINGLE) begin
      if (use_ref && (ref_done_count != 1 || ref_fail_seen !== want_fail))
        fail($sformatf(
             "%s: ref_done %0d times, ref_fail %b, expected once with %b",
             what,
             ref_done_count,
             ref_fail_seen,
             want_fail
             ));
      if (!use_ref && ref_done_count != 0)
        fail($sformatf("%s: ref_done without a reference", what));
      if (want_fail && fault_count[FLT_REF_CRC] == 0) fail($sformatf("%s: no REF_CRC fault", what));
      check_faults(what, want_fail ? FAULT_W'(1) << FLT_REF_CRC : '0);
      if (action == RUN && corrected != 0) fail($sformatf("%s: %0d corrections", what, corrected));
      if (y_plan.size() != 0 || uv_plan.size() != 0)
        fail($sformatf(
             "%s: %0d luma and %0d chroma bursts never issued", what, y_plan.size(), uv_plan.size()
             ));
    end else if (action != BUS_FAULT) begin
      if (ref_done_count > 1 || (ref_done_count == 1 && ref_fail_seen !== 1'b0))
        fail(
            $sformatf(
            "%s: ref_done %0d times, ref_fail %b after a flush", what, ref_done_count, ref_fail_seen
            ));
      check_faults(what, (action == DOUBLE) ? FAULT_W'(1) << FLT_ECC_DATA : '0);
    end
    $display(
        "  frame %0d: %0d luma and %0d chroma beats out, ref_done %0d, faults%s, %0d corrected, cycle %0d",
        count, y_seen, uv_seen, ref_done_count, fault_list(), corrected, cycles);
  endtask

  // Drive the first frame of a case before any start, which the unit must pass through
  task automatic pass_before_start(int index);
    int waited;
    int quiet;
    load_frame(index, 0);
    y_seen   = 0;
    uv_seen  = 0;
    y_taken  = 0;
    filtered = 1'b0;
    for (int fault_bit = 0; fault_bit < FAULT_W; fault_bit++) fault_count[fault_bit] = 0;
    corrected = 0;
    ref_done_count = 0;
    expect_frame(1'b1);
    $display("reset pass: %0dx%0d %s frame with enable %b and no start, cycle %0d", width, height,
             format.name(), cfg.enable, cycles);
    drive(0, y_beats);

    // Wait for the last beat out and an idle unit
    waited = 0;
    while (waited < 200 && !(frame.idle === 1'b1 && y_expect.size() == 0 && uv_expect.size() == 0
                             && y_out.valid !== 1'b1 && uv_out.valid !== 1'b1)) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 200)
      fail($sformatf(
           "reset pass: idle %b with %0d luma and %0d chroma beats missing 200 cycles after the input",
           frame.idle,
           y_expect.size(),
           uv_expect.size()
           ));

    // Check that the unit stays idle past the quiet wait after reset, which alone holds back
    // any address. No beat has been answered since reset, so the wait began at last_rvalid.
    quiet = 0;
    while (quiet < 20 || cycles < last_rvalid + longint'(resp_limit) + 50) begin
      @(posedge clk);
      quiet++;
      if (frame.idle !== 1'b1 || y_out.valid !== 1'b0 || uv_out.valid !== 1'b0) begin
        fail($sformatf(
             "reset pass: idle %b, luma valid %b, chroma valid %b %0d cycles after the frame",
             frame.idle,
             y_out.valid,
             uv_out.valid,
             quiet
             ));
        break;
      end
    end
    if (y_seen != y_beats || uv_seen != uv_beats)
      fail($sformatf(
           "reset pass: %0d luma and %0d chroma beats out, expected %0d and %0d",
           y_seen,
           uv_seen,
           y_beats,
           uv_beats
           ));
    if (ref_done_count != 0) fail("reset pass: ref_done without a start");
    check_faults("reset pass", '0);
    if (corrected != 0) fail($sformatf("reset pass: %0d corrections", corrected));

    y_expect.delete();
    uv_expect.delete();
    $display(
        "reset pass: %0d luma and %0d chroma beats out, idle after %0d cycles and for %0d more, %0d bursts, cycle %0d",
        y_seen, uv_seen, waited, quiet, bursts_seen, cycles);
  endtask

  task automatic run_case(int index);
    load_case(index, 1'b1);
    // Let the unit see the new settings before the frame starts
    repeat (4) @(posedge clk);
    for (int count = 0; count < int'(case_words[C_FRAMES]); count++) run_frame(index, count);
  endtask

  initial begin
    int cases;
    int last_case;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/tnr_unit";
    if (!$value$plusargs("case=%d", first_case)) first_case = 0;
    if (!$value$plusargs("cases=%d", case_limit)) case_limit = MAX_CASES;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 4000000;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 10;
    if (!$value$plusargs("ardrop=%d", ar_drop_percent)) ar_drop_percent = 20;
    if (!$value$plusargs("rdrop=%d", r_drop_percent)) r_drop_percent = 10;
    if (!$value$plusargs("latency=%d", latency)) latency = 40;
    if (!$value$plusargs("jitter=%d", jitter)) jitter = 20;
    if (!$value$plusargs("exokay=%d", exokay_percent)) exokay_percent = 5;
    if (!$value$plusargs("flip_bit=%d", flip_bit)) flip_bit = -1;
    reset_pass = $test$plusargs("reset_pass");
    flush_start = $test$plusargs("flush_start");
    timing_checks = (ready_percent == 100);
    bus_fault = 0;
    bus_burst = -1;
    bus_event = -1;
    stop_drive = 1'b0;
    drive_done = 1'b1;
    started = 1'b0;
    drive_state = seed_state(seed, 1);
    sink_state = seed_state(seed, 2);
    rows_state = seed_state(seed, 4);
    $display(
        "tnr test, seed %0d, vectors %s, ready %0d%%, gaps %0d%%, latency %0d+%0d, AR drops %0d%%, R drops %0d%%",
        seed, vectors, ready_percent, gap_percent, latency, jitter, ar_drop_percent,
        r_drop_percent);

    errors = 0;
    frame_id = 0;
    compare_enable = 1'b1;
    bursts_seen = 0;
    u_memory.set_seed(seed);
    u_memory.latency = latency;
    u_memory.jitter = jitter;
    u_memory.ar_drop_percent = ar_drop_percent;
    u_memory.r_drop_percent = r_drop_percent;
    u_memory.exokay_percent = exokay_percent;
    u_injection.clear();
    frame.flush = 1'b0;
    link.start = 1'b0;
    link.use_ref = 1'b0;
    link.y_base = '0;
    link.uv_base = '0;
    link.crc_y = '0;
    link.crc_uv = '0;
    link.y_rows_ok = '0;
    link.uv_rows_ok = '0;
    y_in.valid = 1'b0;
    y_in.sof = 1'b0;
    y_in.eol = 1'b0;
    y_in.data = '0;
    uv_in.valid = 1'b0;
    uv_in.sof = 1'b0;
    uv_in.eol = 1'b0;
    uv_in.data = '0;
    $readmemh({vectors, "/cases.hex"}, case_count);
    cases = int'(case_count[0]);
    if (cases < 1 || cases > MAX_CASES) $fatal(1, "bad case count %0d in %s", cases, vectors);
    last_case = (first_case + case_limit < cases) ? first_case + case_limit : cases;

    load_case(first_case, 1'b0);
    rst = 1'b1;
    repeat (8) @(posedge clk);
    if (y_in.ready !== 1'b0 || uv_in.ready !== 1'b0) fail("input ready high in reset");
    rst <= 1'b0;
    last_rvalid   = cycles;
    quiet_pending = 1'b1;
    repeat (5) @(posedge clk);
    if (reset_pass) pass_before_start(first_case);

    for (int index = first_case; index < last_case; index++) run_case(index);

    repeat (20) @(posedge clk);
    if (fault.fault !== '0) fail("fault still raised at the end");
    errors += u_injection.errors;
    $display("%0d bursts, %0d beats answered, at most %0d outstanding, %0d cycles", bursts_seen,
             u_memory.r_count, u_memory.max_read_outstanding, cycles);
    if (u_memory.unloaded_reads != 0)
      fail($sformatf("%0d beats read outside the reference planes", u_memory.unloaded_reads));
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tnr test failed");
    end
    $finish;
  end

endmodule
