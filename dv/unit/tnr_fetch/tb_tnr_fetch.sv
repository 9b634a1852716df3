// Fetch engine unit testbench

`timescale 1ns / 1ps

// Reference stream consumer and checker
module tb_tnr_fetch_sink
  import klt_tb_pkg::*;
#(
    parameter string NAME = "y_ref"
) (
    input logic          clk,
    input logic          rst,
    input logic          flush,
          klt_pix_if.snk stream
);

  logic [31:0] expected[$];
  bit compare_enable = 1'b1;
  bit paced = 1'b0;
  logic paced_ready = 1'b0;
  logic random_ready = 1'b0;
  int unsigned ready_percent = 100;
  int unsigned taken = 0;
  int unsigned suppressed = 0;
  int unsigned mismatches = 0;
  int unsigned quiet_mismatches = 0;
  bit count_quietly = 1'b0;
  logic [31:0] random_state = 32'h0000_0011;

  logic held_valid = 1'b0;
  logic [21:0] held_beat;
  int unsigned settle = 0;

  assign stream.ready = paced ? paced_ready : random_ready;

  function automatic void set_seed(input int unsigned seed, input int unsigned stream_number);
    random_state = seed_state(seed, stream_number);
  endfunction

  // Expect the beats of a file from the next beat on
  function automatic void expect_file(input string file_name);
    if (read_hex(file_name, expected) <= 0)
      $fatal(1, "%s: no expected beats in %s", NAME, file_name);
    taken = 0;
    compare_enable = 1'b1;
    count_quietly = 1'b0;
    quiet_mismatches = 0;
  endfunction

  function automatic void expect_nothing();
    expected.delete();
    taken = 0;
    compare_enable = 1'b1;
  endfunction

  function automatic void error(input string message);
    tb_error($sformatf("%s: %s", NAME, message));
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      random_ready <= 1'b0;
      held_valid = 1'b0;
      settle = 2;
    end else begin
      if ($isunknown(stream.valid)) error("valid unknown out of reset");

      // A beat once shown stays until taken, except across a flush
      if (flush) settle = 3;
      if (settle != 0) settle--;
      else if (held_valid && (stream.valid !== 1'b1 || {stream.sof, stream.eol, stream.data} !== held_beat))
        error($sformatf("beat %0d withdrawn or changed before it was taken", taken));
      held_valid = stream.valid && !stream.ready;
      held_beat  = {stream.sof, stream.eol, stream.data};

      // Compare each beat taken with the model
      if (stream.valid && stream.ready) begin
        if (!compare_enable && count_quietly && taken < expected.size() &&
            {stream.sof, stream.eol, stream.data} !== expected[taken][21:0])
          quiet_mismatches++;
        if (compare_enable) begin
          if (taken >= expected.size()) begin
            error($sformatf(
                  "beat %0d (%h sof %b eol %b) beyond the %0d beats of the frame",
                  taken,
                  stream.data,
                  stream.sof,
                  stream.eol,
                  expected.size()
                  ));
          end else if ({stream.sof, stream.eol, stream.data} !== expected[taken][21:0]) begin
            mismatches++;
            if (mismatches <= 10)
              error($sformatf(
                    "beat %0d: data %h sof %b eol %b, expected %h sof %b eol %b",
                    taken,
                    stream.data,
                    stream.sof,
                    stream.eol,
                    expected[taken][19:0],
                    expected[taken][21],
                    expected[taken][20]
                    ));
            else suppressed++;
          end
        end
        taken++;
      end
      random_ready <= chance(random_state, ready_percent);
    end
  end

endmodule

module tb_tnr_fetch;
  import klt_pkg::*;
  import klt_tb_pkg::*;
  import klt_tb_axi_read_pkg::*;

  localparam int unsigned CFG_WORDS = 14;
  localparam int unsigned FIFO_BEATS = klt_pkg::TNR_FIFO_DEPTH;
  localparam int unsigned Y = 0;
  localparam int unsigned UV = 1;
  localparam int unsigned FRAME_LIMIT = 600000;
  localparam int unsigned CODE_W = AXI_DATA_W / 2 + RAM_CHECK_W;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = !clk;

  // Design under test
  geom_cfg_t geom;
  format_e format;
  logic [15:0] y_stride;
  logic [15:0] uv_stride;
  logic [15:0] resp_limit;
  logic flush;
  logic busy;
  inj_req_t inj;
  logic inj_done;

  klt_tnr_if link ();
  klt_pix_if #(.LANE_W(YUV_W)) y_ref ();
  klt_pix_if #(.LANE_W(YUV_W)) uv_ref ();
  klt_fault_if fault ();

  logic [3:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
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

  klt_tnr_fetch u_dut (
      .clk          (clk),
      .rst          (rst),
      .geom         (geom),
      .format       (format),
      .y_stride     (y_stride),
      .uv_stride    (uv_stride),
      .resp_limit   (resp_limit),
      .flush        (flush),
      .link         (link),
      .busy         (busy),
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
      .y_ref        (y_ref),
      .uv_ref       (uv_ref),
      .fault        (fault),
      .inj          (inj),
      .inj_done     (inj_done)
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

  tb_tnr_fetch_sink #(
      .NAME("y_ref")
  ) u_y_sink (
      .clk   (clk),
      .rst   (rst),
      .flush (flush),
      .stream(y_ref)
  );

  tb_tnr_fetch_sink #(
      .NAME("uv_ref")
  ) u_uv_sink (
      .clk   (clk),
      .rst   (rst),
      .flush (flush),
      .stream(uv_ref)
  );

  klt_tb_injection u_injection (
      .clk    (clk),
      .rst    (rst),
      .done   (inj_done),
      .request(inj)
  );

  // Run settings
  string mode;
  string vectors;
  int unsigned seed;
  int unsigned watchdog_limit;
  int unsigned case_limit;
  bit live_crc = 1'b0;
  bit trace;
  bit quiet_frames = 1'b0;
  logic [31:0] random_state;
  longint unsigned cycle = 0;

  // Loaded case
  logic [63:0] case_cfg[CFG_WORDS];
  string case_dir;
  int unsigned case_index;
  format_e case_format;
  int unsigned case_width;
  int unsigned case_height;
  logic [AXI_ADDR_W-1:0] case_base[2];
  logic [15:0] case_stride[2];
  logic [31:0] case_crc[2];
  logic [AXI_ADDR_W-1:0] tamper_addr;
  logic [7:0] tamper_value;
  int unsigned model_bursts[2];
  int unsigned row_bytes;
  int unsigned plane_rows[2];
  bit case_loaded[int unsigned];

  // Frame under watch
  bit reads_open = 1'b0;
  bit first_ar_due = 1'b0;
  logic [AXI_ADDR_W-1:0] next_addr[2];
  int unsigned next_row[2];
  int unsigned row_left[2];
  int unsigned bursts_seen[2];
  longint unsigned row_release[2][2160];
  longint unsigned row_first_ar[2][2160];
  longint unsigned frame_start_cycle;
  longint unsigned first_ar_cycle;
  bit expect_empty = 1'b0;

  // Port history
  bit ar_prev_waiting = 1'b0;
  int unsigned memory_outstanding = 0;
  longint unsigned first_ar_beats = 0;
  bit wait_expected = 1'b0;
  int unsigned quiet_run = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned frame_tag = 0;
  longint unsigned bytes_in[2];
  longint unsigned bytes_out[2];
  longint unsigned level_peak[2];
  logic [31:0] beat_crc[2];
  longint unsigned bytes_at_fault[2];
  bit fault_seen = 1'b0;
  int unsigned busy_low_run = 0;
  longint unsigned flush_cycle = 0;
  bit flush_closing = 1'b0;
  longint unsigned closed_cycle = 0;
  string closed_by = "no frame yet";

  // Faults and outcomes
  logic [FAULT_W-1:0] allowed_faults = '0;
  int unsigned fault_count[FAULT_W];
  longint unsigned fault_cycle[FAULT_W];
  int unsigned corrected_total = 0;
  int unsigned ref_done_count = 0;
  bit ref_fail_seen = 1'b0;
  longint unsigned ref_done_cycle = 0;
  int unsigned read_error_count = 0;

  function automatic void error(input string message);
    tb_error(message);
  endfunction

  function automatic int unsigned draw(input int unsigned limit);
    return next_random(random_state) % limit;
  endfunction

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(watchdog_limit))
      $fatal(1, "watchdog: no end after %0d cycles", watchdog_limit);
  end

  // Classify a new address: the next burst of one plane, inside its row, after its row was answered
  function automatic void check_burst(input logic [AXI_ADDR_W-1:0] addr, input int unsigned beats);
    int unsigned plane;
    int unsigned rows_ok;
    int unsigned bytes;
    if (!reads_open) begin
      error($sformatf(
            "burst at %h of %0d beats with no frame reading, %0d cycles after the reads ended (%s)",
            addr,
            beats,
            cycle - closed_cycle,
            closed_by
            ));
      return;
    end
    if (next_row[Y] < plane_rows[Y] && addr == next_addr[Y]) plane = Y;
    else if (next_row[UV] < plane_rows[UV] && addr == next_addr[UV]) plane = UV;
    else begin
      error($sformatf(
            "burst at %h is neither the next luma burst at %h (row %0d) nor the next chroma burst at %h (row %0d), %0d cycles after the start",
            addr,
            next_addr[Y],
            next_row[Y],
            next_addr[UV],
            next_row[UV],
            cycle - frame_start_cycle
            ));
      return;
    end
    bytes   = beats * BEAT_BYTES;
    rows_ok = (plane == Y) ? int'(link.y_rows_ok) : int'(link.uv_rows_ok);
    if (next_row[plane] >= rows_ok)
      error(
          $sformatf(
          "%s burst for row %0d with rows_ok %0d", plane_name(plane == UV), next_row[plane], rows_ok
          ));
    if (bytes > row_left[plane])
      error($sformatf(
            "%s burst at %h of %0d beats runs %0d bytes past the end of row %0d",
            plane_name(
                plane == UV
            ),
            addr,
            beats,
            bytes - row_left[plane],
            next_row[plane]
            ));
    if (first_ar_due && plane != Y && link.y_rows_ok != '0)
      error($sformatf("first burst of the frame is a chroma burst, with both FIFOs empty"));
    if (first_ar_due && memory_outstanding != 0)
      error($sformatf(
            "first burst of the frame issued with %0d bursts of earlier frames outstanding",
            memory_outstanding
            ));
    if (first_ar_due) begin
      first_ar_cycle = cycle;
      first_ar_beats = u_memory.r_count;
    end
    first_ar_due = 1'b0;
    expect_empty = 1'b0;
    if (row_left[plane] == row_bytes) row_first_ar[plane][next_row[plane]] = cycle;
    bursts_seen[plane]++;
    if (bytes >= row_left[plane]) begin
      next_row[plane]++;
      next_addr[plane] = case_base[plane] + AXI_ADDR_W'(next_row[plane]) * case_stride[plane];
      row_left[plane]  = row_bytes;
    end else begin
      next_addr[plane] = addr + AXI_ADDR_W'(bytes);
      row_left[plane] -= bytes;
    end
  endfunction

  // Sample the memory's count away from the clock edge
  always @(negedge clk) memory_outstanding = u_memory.read_outstanding;

  // Watch the read port
  always @(posedge clk) begin
    if (rst) begin
      ar_prev_waiting = 1'b0;
      quiet_run = 0;
      wait_expected = 1'b1;
    end else begin
      bit ar_new;
      ar_new = arvalid === 1'b1 && !ar_prev_waiting;

      // Hold new addresses back until R has been quiet for resp_limit cycles
      if (wait_expected && quiet_run >= int'(resp_limit)) wait_expected = 1'b0;
      if (ar_new && wait_expected)
        error($sformatf(
              "burst at %h issued after %0d quiet cycles of a wait for %0d",
              araddr,
              quiet_run,
              resp_limit
              ));
      if (ar_new) check_burst(araddr, int'(arlen) + 1);

      // Print the port's traffic when asked
      if (trace) begin
        if (ar_new) $display("    %0d: address %h, %0d beats", cycle, araddr, arlen + 1);
        if (arvalid === 1'b1 && arready) $display("    %0d: address %h taken", cycle, araddr);
        if (rvalid && rready && (rresp != 2'd0 || rlast))
          $display("    %0d: last or error beat, resp %0d", cycle, rresp);
        if (fault.fault != '0) $display("    %0d: fault %b", cycle, fault.fault);
        if (flush) $display("    %0d: flush", cycle);
      end

      // A flush ends the frame's reads. An address shown in the cycle after it was chosen in the flush cycle, so
      // the reads close one cycle later.
      if (flush_closing && reads_open) begin
        reads_open   = 1'b0;
        closed_cycle = flush_cycle;
        closed_by    = "flush";
      end
      flush_closing = flush;
      if (flush) flush_cycle = cycle;

      // Close the frame's reads at a bus error, and start the wait at a read-order fault or a time-out
      if (fault.fault[FLT_BUS_ERROR] === 1'b1 && reads_open) begin
        reads_open   = 1'b0;
        closed_cycle = cycle;
        closed_by    = "FLT_BUS_ERROR";
      end
      if (fault.fault[FLT_READ_ORDER] === 1'b1 || fault.fault[FLT_BUS_TIMEOUT] === 1'b1)
        wait_expected = 1'b1;

      // Keep the bytes taken up to the first bus fault, which bound what the streams may give
      if (!fault_seen && (fault.fault[FLT_BUS_ERROR] === 1'b1 || fault.fault[FLT_READ_ORDER] === 1'b1 ||
                          fault.fault[FLT_BUS_TIMEOUT] === 1'b1)) begin
        fault_seen = 1'b1;
        bytes_at_fault[Y] = bytes_in[Y];
        bytes_at_fault[UV] = bytes_in[UV];
      end

      // Count each plane's beats of the frame under watch, by the memory's tag of their burst
      if (rvalid && rready) begin
        last_beat_cycle = cycle;
        if (u_memory.shown_tag == frame_tag) begin
          int unsigned plane;
          plane = (u_memory.shown_addr >= case_base[UV] &&
                   u_memory.shown_addr < case_base[UV] + AXI_ADDR_W'(plane_rows[UV]) * case_stride[UV]) ? UV : Y;
          bytes_in[plane] += BEAT_BYTES;
          for (int lane = 0; lane < int'(BEAT_BYTES); lane++)
          beat_crc[plane] = crc32_byte(beat_crc[plane], rdata[8*lane+:8]);
        end
      end
      ar_prev_waiting = arvalid === 1'b1 && !arready;

      // The wait counts its quiet cycles from the cycle in which no address is presented any more
      quiet_run = (rvalid || arvalid === 1'b1) ? 0 : quiet_run + 1;

      // The wait after a time-out counts its quiet cycles from its start, one cycle before the fault pulse at
      // the port, so the silence that led to the time-out does not count
      if (fault.fault[FLT_BUS_TIMEOUT] === 1'b1 && quiet_run > 2) quiet_run = 2;
    end
  end

  // Count the bytes that each stream has taken out of its FIFO
  function automatic int unsigned beat_bytes();
    return (case_format == FMT_P010) ? 4 : 2;
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      if (y_ref.valid && y_ref.ready) bytes_out[Y] += beat_bytes();
      if (uv_ref.valid && uv_ref.ready) bytes_out[UV] += beat_bytes();
      for (int plane = 0; plane < 2; plane++) begin
        if (bytes_in[plane] > bytes_out[plane] && (bytes_in[plane] - bytes_out[plane] + 15) / 16 > level_peak[plane])
          level_peak[plane] = (bytes_in[plane] - bytes_out[plane] + 15) / 16;
      end
      if (expect_empty && (y_ref.valid || uv_ref.valid))
        error($sformatf("reference beat shown after the flush, before the next frame read anything"
              ));
    end
  end

  // Check busy while a stream shows a beat or a burst is outstanding outside the wait, allowing two cycles for
  // the flag's register
  always @(posedge clk) begin
    if (rst) begin
      busy_low_run = 0;
    end else begin
      if (busy !== 1'b1 && (y_ref.valid || uv_ref.valid || (memory_outstanding != 0 && !wait_expected)))
        busy_low_run++;
      else busy_low_run = 0;
      if (busy_low_run == 3)
        error($sformatf(
              "busy low in cycle %0d with %0d bursts outstanding, beats shown %b %b",
              cycle,
              memory_outstanding,
              y_ref.valid,
              uv_ref.valid
              ));
    end
  end

  // Collect faults, corrections and reference outcomes
  always @(posedge clk) begin
    if (!rst) begin
      if ($isunknown(fault.fault) || $isunknown(fault.corrected) || $isunknown(link.ref_done))
        error("fault or ref_done unknown out of reset");
      for (int index = 0; index < FAULT_W; index++) begin
        if (fault.fault[index] === 1'b1) begin
          fault_count[index]++;
          fault_cycle[index] = cycle;
          if (!allowed_faults[index]) error($sformatf("unexpected fault bit %0d", index));
        end
      end
      corrected_total += fault.corrected;

      // read_error pulses with every bus error and time-out, and with nothing else
      if (link.read_error !== (fault.fault[FLT_BUS_ERROR] || fault.fault[FLT_BUS_TIMEOUT]))
        error($sformatf(
              "read_error %b beside BUS_ERROR %b and BUS_TIMEOUT %b",
              link.read_error,
              fault.fault[FLT_BUS_ERROR],
              fault.fault[FLT_BUS_TIMEOUT]
              ));
      if (link.read_error === 1'b1) read_error_count++;
      if (link.ref_done === 1'b1) begin
        ref_done_count++;
        ref_fail_seen  = link.ref_fail;
        ref_done_cycle = cycle;
      end
    end
  end

  // Case vectors
  task automatic load_case(input int unsigned index);
    int count;
    case_index = index;
    case_dir   = $sformatf("%s/case%0d", vectors, index);
    $readmemh({case_dir, "/cfg.hex"}, case_cfg);
    case_format = format_e'(case_cfg[0][0]);
    case_width = int'(case_cfg[1]);
    case_height = int'(case_cfg[2]);
    case_base[Y] = case_cfg[3][AXI_ADDR_W-1:0];
    case_base[UV] = case_cfg[4][AXI_ADDR_W-1:0];
    case_stride[Y] = case_cfg[5][15:0];
    case_stride[UV] = case_cfg[6][15:0];
    case_crc[Y] = case_cfg[7][31:0];
    case_crc[UV] = case_cfg[8][31:0];
    tamper_addr = case_cfg[9][AXI_ADDR_W-1:0];
    tamper_value = case_cfg[10][7:0];
    model_bursts[Y] = int'(case_cfg[11]);
    model_bursts[UV] = int'(case_cfg[12]);
    row_bytes = (case_format == FMT_P010) ? 2 * case_width : case_width;
    plane_rows[Y] = case_height;
    plane_rows[UV] = case_height / 2;
    if (!case_loaded.exists(index)) begin
      count = u_memory.load({case_dir, "/mem.txt"});
      if (count != int'(case_cfg[13]))
        $fatal(1, "case %0d: %0d memory beats read, %0d expected", index, count, case_cfg[13]);
      case_loaded[index] = 1'b1;
    end
    $display("case %0d: %s %0dx%0d, Y at %h stride %0d, UV at %h stride %0d, cycle %0d", index,
             case_format == FMT_P010 ? "P010" : "NV12", case_width, case_height, case_base[Y],
             case_stride[Y], case_base[UV], case_stride[UV], cycle);
  endtask

  // Committed settings of the loaded case
  task automatic commit_case();
    @(negedge clk);
    geom.width = WIDTH_W'(case_width);
    geom.height = HEIGHT_W'(case_height);
    geom.bayer = BAYER_RGGB;
    format = case_format;
    y_stride = case_stride[Y];
    uv_stride = case_stride[UV];
  endtask

  function automatic void clear_outcomes();
    for (int index = 0; index < FAULT_W; index++) fault_count[index] = 0;
    corrected_total  = 0;
    ref_done_count   = 0;
    ref_fail_seen    = 1'b0;
    read_error_count = 0;
  endfunction

  // Give the start pulse of a frame, then scramble the values that are valid with it alone. The CRCs stay, because
  // the engine samples them at its compare.
  task automatic start_frame(input bit use_ref, input logic [31:0] crc_y, input logic [31:0] crc_uv,
                             input int unsigned y_rows_ok, input int unsigned uv_rows_ok,
                             input bit in_reset_cycle = 1'b0);
    @(negedge clk);
    if (in_reset_cycle) rst = 1'b0;
    link.start = 1'b1;
    link.use_ref = use_ref;
    link.y_base = case_base[Y];
    link.uv_base = case_base[UV];
    link.crc_y = crc_y;
    link.crc_uv = crc_uv;
    link.y_rows_ok = HEIGHT_W'(y_rows_ok);
    link.uv_rows_ok = HEIGHT_W'(uv_rows_ok);
    for (int plane = 0; plane < 2; plane++) begin
      next_addr[plane] = case_base[plane];
      next_row[plane] = 0;
      row_left[plane] = row_bytes;
      bursts_seen[plane] = 0;
      bytes_in[plane] = 0;
      bytes_out[plane] = 0;
      level_peak[plane] = 0;
      beat_crc[plane] = 32'hFFFF_FFFF;
    end
    reads_open   = use_ref;
    first_ar_due = use_ref;
    fault_seen   = 1'b0;
    frame_tag++;
    u_memory.tag = frame_tag;
    frame_start_cycle = cycle;
    @(negedge clk);
    link.start   = 1'b0;
    link.use_ref = 1'(draw(2));
    link.y_base  = AXI_ADDR_W'({next_random(random_state), next_random(random_state)});
    link.uv_base = AXI_ADDR_W'({next_random(random_state), next_random(random_state)});
  endtask

  task automatic pulse_flush();
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    u_y_sink.compare_enable = 1'b0;
    u_uv_sink.compare_enable = 1'b0;
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input string what);
    int unsigned limit;
    limit = 0;
    while (u_memory.pending() != 0 || u_memory.stray_waiting != 0) begin
      @(posedge clk);
      if (++limit > FRAME_LIMIT) begin
        error($sformatf("%s: memory still holds %0d bursts", what, u_memory.pending()));
        return;
      end
    end
  endtask

  task automatic wait_fault(input int unsigned bit_index, input string what);
    int unsigned limit;
    limit = 0;
    while (fault_count[bit_index] == 0) begin
      @(posedge clk);
      if (++limit > FRAME_LIMIT) begin
        error($sformatf("%s: no fault bit %0d after %0d cycles", what, bit_index, FRAME_LIMIT));
        return;
      end
    end
  endtask

  // Wait for a fault, or for every beat of the frame and a margin
  task automatic wait_fault_or_end(input int unsigned bit_index);
    int unsigned after;
    after = 0;
    while (fault_count[bit_index] == 0 && after < 200) begin
      @(posedge clk);
      if (u_y_sink.taken >= u_y_sink.expected.size() && u_uv_sink.taken >= u_uv_sink.expected.size())
        after++;
      if (cycle - frame_start_cycle > FRAME_LIMIT) break;
    end
  endtask

  // Check the end of a clean frame: streams, outcome, bursts and the busy flag
  task automatic finish_frame(input string label, input bit expect_fail);
    int unsigned limit;
    int unsigned total [2];
    total[Y] = u_y_sink.expected.size();
    total[UV] = u_uv_sink.expected.size();
    limit = 0;
    while (u_y_sink.taken < total[Y] || u_uv_sink.taken < total[UV] || ref_done_count == 0) begin
      @(posedge clk);
      if (++limit > FRAME_LIMIT) begin
        error($sformatf(
              "%s: frame stuck with %0d of %0d luma and %0d of %0d chroma beats taken, %0d ref_done",
              label,
              u_y_sink.taken,
              total[Y],
              u_uv_sink.taken,
              total[UV],
              ref_done_count
              ));
        return;
      end
    end
    wait_drained(label);
    wait_cycles(40);
    if (ref_done_count != 1) error($sformatf("%s: ref_done %0d times", label, ref_done_count));
    if (ref_fail_seen !== expect_fail)
      error($sformatf("%s: ref_fail %b, expected %b", label, ref_fail_seen, expect_fail));
    if (fault_count[FLT_REF_CRC] != (expect_fail ? 1 : 0))
      error($sformatf("%s: FLT_REF_CRC raised %0d times", label, fault_count[FLT_REF_CRC]));
    if (ref_done_cycle < last_beat_cycle)
      error($sformatf(
            "%s: ref_done in cycle %0d before the last beat in cycle %0d",
            label,
            ref_done_cycle,
            last_beat_cycle
            ));
    if (u_y_sink.taken != total[Y] || u_uv_sink.taken != total[UV])
      error($sformatf(
            "%s: %0d luma and %0d chroma beats taken, expected %0d and %0d",
            label,
            u_y_sink.taken,
            u_uv_sink.taken,
            total[Y],
            total[UV]
            ));
    for (int plane = 0; plane < 2; plane++) begin
      if (!expect_fail && ~beat_crc[plane] != case_crc[plane])
        error($sformatf(
              "%s: %s CRC of the beats taken is %h, the model's %h",
              label,
              plane_name(
                  plane == UV
              ),
              ~beat_crc[plane],
              case_crc[plane]
              ));
      if (next_row[plane] != plane_rows[plane])
        error($sformatf(
              "%s: %s plane read to row %0d of %0d",
              label,
              plane_name(
                  plane == UV
              ),
              next_row[plane],
              plane_rows[plane]
              ));
    end
    if (busy !== 1'b0)
      error($sformatf("%s: busy %b with every beat taken and nothing outstanding", label, busy));
    if (!quiet_frames)
      $display(
          "  %s: done in %0d cycles, bursts %0d luma and %0d chroma (model split %0d and %0d), ref_fail %b, %0d outstanding at most",
          label,
          ref_done_cycle - frame_start_cycle,
          bursts_seen[Y],
          bursts_seen[UV],
          model_bursts[Y],
          model_bursts[UV],
          ref_fail_seen,
          u_memory.max_read_outstanding
      );
  endtask

  task automatic expect_case(input bit changed);
    u_y_sink.expect_file({case_dir, changed ? "/y_changed.hex" : "/y.hex"});
    u_uv_sink.expect_file({case_dir, changed ? "/uv_changed.hex" : "/uv.hex"});
  endtask

  task automatic clean_frame(input string label, input bit changed = 1'b0);
    clear_outcomes();
    allowed_faults = changed ? FAULT_W'(1) << FLT_REF_CRC : '0;
    commit_case();
    expect_case(changed);
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    finish_frame(label, changed);
  endtask

  // Let the streams run dry, then check that no beat taken after the fault reached them
  task automatic check_dropped(input string label);
    int unsigned idle;
    wait_drained(label);
    idle = 0;
    while (idle < 100) begin
      @(posedge clk);
      idle = (y_ref.valid || uv_ref.valid) ? 0 : idle + 1;
    end
    for (int plane = 0; plane < 2; plane++) begin
      if (fault_seen && bytes_out[plane] > bytes_at_fault[plane])
        error($sformatf(
              "%s: %s stream gave %0d bytes, %0d were taken before the fault",
              label,
              plane_name(
                  plane == UV
              ),
              bytes_out[plane],
              bytes_at_fault[plane]
              ));
    end
    if (fault_seen)
      $display(
          "  %0d and %0d bytes taken before the fault, %0d and %0d given on the streams",
          bytes_at_fault[Y],
          bytes_at_fault[UV],
          bytes_out[Y],
          bytes_out[UV]
      );
  endtask

  // End a misbehaving frame with the frame abort's flush, then check that the next frame is whole
  task automatic abort_frame(input string label);
    check_dropped(label);
    pulse_flush();
    wait_cycles(2);
  endtask

  task automatic recover(input string label);
    abort_frame(label);
    clean_frame({label, ", next frame"});
  endtask

  task automatic set_traffic(input int unsigned latency, input int unsigned jitter,
                             input int unsigned drop, input int unsigned ready);
    u_memory.latency = latency;
    u_memory.jitter = jitter;
    u_memory.ar_drop_percent = drop;
    u_memory.r_drop_percent = drop;
    u_y_sink.ready_percent = ready;
    u_uv_sink.ready_percent = ready;
  endtask

  // Tests

  // Every case, the second pass with EXOKAY on a quarter of the bursts and random RID
  task automatic test_clean();
    for (int unsigned index = 0; index < case_limit; index++) begin
      load_case(index);
      clean_frame($sformatf("case %0d clean", index));
    end
    u_memory.exokay_percent = 25;
    u_memory.random_rid = 1'b1;
    for (int unsigned index = 0; index < case_limit; index++) begin
      load_case(index);
      clean_frame($sformatf("case %0d with EXOKAY and random RID", index));
    end
  endtask

  // Changed byte, unfiltered frame and an injection meant for another store
  task automatic test_crc();
    for (int unsigned index = 0; index < 4; index++) begin
      logic [7:0] original;
      load_case(index);
      clean_frame($sformatf("case %0d before the change", index));
      original = u_memory.peek(tamper_addr);
      u_memory.poke(tamper_addr, tamper_value);
      $display("  byte %h changed from %h to %h", tamper_addr, original, tamper_value);
      clean_frame($sformatf("case %0d changed byte", index), 1'b1);
      u_memory.poke(tamper_addr, original);
      clean_frame($sformatf("case %0d byte restored", index));
    end

    $display("frame without a reference");
    clear_outcomes();
    u_y_sink.expect_nothing();
    u_uv_sink.expect_nothing();
    start_frame(1'b0, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    wait_cycles(2000);
    if (ref_done_count != 0) error("ref_done on a frame without a reference");
    if (u_memory.pending() != 0 || bursts_seen[Y] + bursts_seen[UV] != 0)
      error("frame without a reference read");

    $display("injection armed for the line buffer");
    u_injection.restart();
    u_injection.arm(INJ_TNR_ROWS, 5, 1'b0);
    clean_frame("injection for another store");
    u_injection.check("flip armed for target 30", 0);
    if (corrected_total != 0) error($sformatf("%0d corrections with no flip", corrected_total));
    u_injection.disarm();
  endtask

  // Rows answered one by one from a start value: no burst may run ahead of rows_ok
  task automatic rows_frame(input string label, input int unsigned y_start,
                            input int unsigned uv_start, input int unsigned gap,
                            input bit prompt_reads);
    int unsigned start_rows[2];
    int unsigned prompt;
    int unsigned released;
    commit_case();
    expect_case(1'b0);
    clear_outcomes();
    allowed_faults = '0;
    start_rows[Y]  = y_start;
    start_rows[UV] = uv_start;
    for (int plane = 0; plane < 2; plane++)
      for (int row = 0; row < 2160; row++) begin
        row_release[plane][row]  = 0;
        row_first_ar[plane][row] = 0;
      end
    start_frame(1'b1, live_crc ? next_random(random_state) : case_crc[Y], live_crc ? next_random(
                random_state) : case_crc[UV], start_rows[Y], start_rows[UV]);
    fork
      begin
        int unsigned y_rows;
        int unsigned uv_rows;
        y_rows  = start_rows[Y];
        uv_rows = start_rows[UV];
        while (y_rows < plane_rows[Y] || uv_rows < plane_rows[UV]) begin
          wait_cycles(gap);
          @(negedge clk);
          if (y_rows < plane_rows[Y]) begin
            row_release[Y][y_rows] = cycle;
            y_rows++;
            link.y_rows_ok = HEIGHT_W'(y_rows);
          end
          if (uv_rows < plane_rows[UV] && (y_rows % 2 == 0 || y_rows == plane_rows[Y])) begin
            row_release[UV][uv_rows] = cycle;
            uv_rows++;
            link.uv_rows_ok = HEIGHT_W'(uv_rows);
          end

          // Keep a plane's CRC wrong until its last row is counted, as the DMA may
          if (live_crc) begin
            link.crc_y  = (y_rows == plane_rows[Y]) ? case_crc[Y] : next_random(random_state);
            link.crc_uv = (uv_rows == plane_rows[UV]) ? case_crc[UV] : next_random(random_state);
          end
        end
      end
      finish_frame(label, 1'b0);
    join

    // Show that each released row was read after, and mostly as soon as, it was answered
    for (int plane = 0; plane < 2; plane++) begin
      prompt   = 0;
      released = 0;
      for (int row = start_rows[plane]; row < plane_rows[plane]; row++) begin
        released++;
        if (row_first_ar[plane][row] < row_release[plane][row])
          error($sformatf(
                "%s row %0d read in cycle %0d, released in cycle %0d",
                plane_name(
                    plane == UV
                ),
                row,
                row_first_ar[plane][row],
                row_release[plane][row]
                ));
        else if (row_first_ar[plane][row] - row_release[plane][row] < 40) prompt++;
        if (row < start_rows[plane] + 3 && !quiet_frames)
          $display(
              "  %s row %0d released in cycle %0d, first burst in cycle %0d",
              plane_name(
                  plane == UV
              ),
              row,
              row_release[plane][row],
              row_first_ar[plane][row]
          );
      end
      $display("  %s: %0d of %0d released rows read within 40 cycles of their release", plane_name(
               plane == UV), prompt, released);
      if (prompt_reads && prompt * 2 < released)
        error($sformatf("%s reads did not follow rows_ok", plane_name(plane == UV)));
    end
  endtask

  task automatic test_rows();
    load_case(1);
    rows_frame("case 1 rows released one by one", 0, 0, 150, 1'b1);
    load_case(2);
    rows_frame("case 2 rows released one by one", 3, 1, 150, 1'b1);
  endtask

  // Bases and use_ref scrambled after the start, CRCs wrong until each plane's last row is counted
  task automatic test_link();
    live_crc = 1'b1;
    for (int unsigned index = 0; index < case_limit; index++) begin
      load_case(index);
      rows_frame($sformatf("case %0d, CRCs final at the last row", index), 0, 0, 10 + draw(60),
                 1'b0);
      load_case(index);
      rows_frame($sformatf("case %0d, last rows held to the end", index), plane_rows[Y] - 1,
                 plane_rows[UV] - 1, 400, 1'b0);
    end
    live_crc = 1'b0;
  endtask

  // Bus error on the burst that covers an address
  task automatic error_frame(input string label, input logic [AXI_ADDR_W-1:0] addr,
                             input bit decerr);
    $display("%s", label);
    u_memory.misbehave(addr, decerr ? ODD_DECERR : ODD_SLVERR);
    clear_outcomes();
    allowed_faults = FAULT_W'(1) << FLT_BUS_ERROR;
    commit_case();
    expect_case(1'b0);
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    wait_fault(FLT_BUS_ERROR, label);
    wait_drained(label);
    wait_cycles(100);
    if (fault_count[FLT_BUS_ERROR] != 1)
      error($sformatf("%s: FLT_BUS_ERROR raised %0d times", label, fault_count[FLT_BUS_ERROR]));
    if (ref_done_count != 0) error($sformatf("%s: ref_done after a bus error", label));
    $display("  fault in cycle %0d, %0d luma and %0d chroma bursts issued, %0d and %0d beats taken",
             fault_cycle[FLT_BUS_ERROR] - frame_start_cycle, bursts_seen[Y], bursts_seen[UV],
             u_y_sink.taken, u_uv_sink.taken);
  endtask

  // Burst that covers an address never answered, or answered half a limit after the time-out
  task automatic timeout_frame(input string label, input logic [AXI_ADDR_W-1:0] addr,
                               input bit late);
    longint unsigned silent;
    $display("%s", label);
    u_memory.misbehave(addr, ODD_HANG);
    clear_outcomes();
    allowed_faults = FAULT_W'(1) << FLT_BUS_TIMEOUT;
    commit_case();
    expect_case(1'b0);
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    wait_fault(FLT_BUS_TIMEOUT, label);
    silent = (last_beat_cycle > u_memory.busy_since) ? last_beat_cycle : u_memory.busy_since;
    $display(
        "  time-out %0d cycles after the last beat, %0d after the memory became busy, limit %0d",
        fault_cycle[FLT_BUS_TIMEOUT] - last_beat_cycle,
        fault_cycle[FLT_BUS_TIMEOUT] - u_memory.busy_since, resp_limit);
    if (fault_cycle[FLT_BUS_TIMEOUT] - silent < resp_limit || fault_cycle[FLT_BUS_TIMEOUT] - silent > resp_limit + 16)
      error($sformatf(
            "%s: time-out %0d cycles into the silence, limit %0d",
            label,
            fault_cycle[FLT_BUS_TIMEOUT] - silent,
            resp_limit
            ));
    if (late) begin
      wait_cycles(resp_limit / 2);
      u_memory.release_hung = 1'b1;
      wait_drained(label);
      u_memory.release_hung = 1'b0;
      $display("  late beats answered up to cycle %0d", last_beat_cycle - frame_start_cycle);
    end else begin
      u_memory.forget();
    end
  endtask

  // RLAST misplaced on the burst that covers an address, or a stray beat
  task automatic order_frame(input string label, input oddity_e kind,
                             input logic [AXI_ADDR_W-1:0] addr);
    $display("%s", label);
    clear_outcomes();
    allowed_faults = FAULT_W'(1) << FLT_READ_ORDER;
    commit_case();
    expect_case(1'b0);
    if (kind == ODD_NONE) begin
      u_memory.stray(1);
    end else begin
      u_memory.misbehave(addr, kind);
      start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    end
    wait_fault(FLT_READ_ORDER, label);
    wait_cycles(4);
    if (fault_count[FLT_READ_ORDER] != 1)
      error($sformatf("%s: FLT_READ_ORDER raised %0d times", label, fault_count[FLT_READ_ORDER]));
    $display("  fault in cycle %0d", fault_cycle[FLT_READ_ORDER] - frame_start_cycle);
  endtask

  // Address of a random beat of the loaded case
  function automatic logic [AXI_ADDR_W-1:0] random_beat(input int unsigned plane);
    return case_base[plane] + AXI_ADDR_W'(draw(plane_rows[plane])) * case_stride[plane] +
        AXI_ADDR_W'(BEAT_BYTES * draw(row_bytes / BEAT_BYTES));
  endfunction

  // SLVERR and DECERR on the first and the last burst of each plane
  task automatic test_errors();
    load_case(3);
    for (int kind = 0; kind < 2; kind++)
      for (int plane = 0; plane < 2; plane++)
        for (int last = 0; last < 2; last++) begin
          string label;
          logic [AXI_ADDR_W-1:0] addr;
          label = $sformatf(
              "%s on the %s %s burst",
              kind ? "DECERR" : "SLVERR",
              last ? "last" : "first",
              plane_name(
                  plane == UV
              )
          );
          addr = case_base[plane];
          if (last)
            addr += AXI_ADDR_W'(plane_rows[plane] - 1) * case_stride[plane] + AXI_ADDR_W'(row_bytes - 16);
          error_frame(label, addr, 1'(kind));
          recover(label);
        end

    // Hold ARREADY low from the third address until after the fault, so that an address waits across it
    $display("SLVERR with an address waiting for ARREADY");
    u_memory.misbehave(case_base[Y], ODD_SLVERR);
    clear_outcomes();
    allowed_faults = FAULT_W'(1) << FLT_BUS_ERROR;
    commit_case();
    expect_case(1'b0);
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    while (bursts_seen[Y] + bursts_seen[UV] < 3) @(posedge clk);
    @(negedge clk);
    u_memory.hold_ar = 1'b1;
    wait_fault(FLT_BUS_ERROR, "SLVERR with an address waiting");
    wait_cycles(20);
    @(negedge clk);
    u_memory.hold_ar = 1'b0;
    wait_drained("SLVERR with an address waiting");
    wait_cycles(100);
    $display("  fault in cycle %0d, %0d luma and %0d chroma bursts issued",
             fault_cycle[FLT_BUS_ERROR] - frame_start_cycle, bursts_seen[Y], bursts_seen[UV]);
    recover("SLVERR with an address waiting");
  endtask

  // An overdue burst: answered late in the wait, then never answered at all
  task automatic test_timeout();
    load_case(3);
    for (int late = 1; late >= 0; late--) begin
      string label;
      label = late ? "burst answered after the time-out" : "burst never answered";
      timeout_frame(label, case_base[Y] + AXI_ADDR_W'(4) * case_stride[Y], 1'(late));
      recover(label);
    end

    // An address that waits for ARREADY is not outstanding, so no time-out
    for (int variant = 0; variant < 2; variant++) begin
      string label;
      label = variant ? "address held for twice the limit in mid-frame" :
          "first address held for twice the limit";
      $display("%s", label);
      clear_outcomes();
      allowed_faults = '0;
      commit_case();
      expect_case(1'b0);
      if (!variant) u_memory.hold_ar = 1'b1;
      start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
      if (variant) begin
        while (bursts_seen[Y] + bursts_seen[UV] < 6) @(posedge clk);
        @(negedge clk);
        u_memory.hold_ar = 1'b1;
      end
      wait_cycles(2 * resp_limit);
      @(negedge clk);
      u_memory.hold_ar = 1'b0;
      finish_frame(label, 1'b0);
    end
  endtask

  // A fault while the next address waits for ARREADY longer than the response limit. The engine forgets the
  // address, which stays on AR, and the quiet wait must last until its beats have come.
  task automatic held_address_frame(input string label, input oddity_e kind,
                                    input int unsigned ending);
    int unsigned fault_bit;
    longint unsigned fault_at;
    $display("%s", label);
    fault_bit = (kind == ODD_HANG) ? FLT_BUS_TIMEOUT : FLT_READ_ORDER;
    clear_outcomes();
    allowed_faults = FAULT_W'(1) << fault_bit;
    commit_case();
    expect_case(1'b0);
    u_memory.misbehave(case_base[Y] + AXI_ADDR_W'(4) * case_stride[Y], kind);
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);

    // Hold ARREADY once the memory has taken the misbehaving burst
    while (u_memory.order_q.size() != 0) @(posedge clk);
    @(negedge clk);
    u_memory.hold_ar = 1'b1;
    wait_fault(fault_bit, label);
    fault_at = cycle;
    if (arvalid !== 1'b1)
      error($sformatf("%s: no address waits for ARREADY at the fault, the case is not set up", label
            ));

    // Keep the address waiting for twice the limit, past where the wait once ended
    wait_cycles(2 * resp_limit);
    if (arvalid !== 1'b1) error($sformatf("%s: the waiting address was withdrawn", label));
    @(negedge clk);
    case (ending)
      0: u_memory.forget();
      1: u_memory.release_hung = 1'b1;
      default: ;
    endcase
    u_memory.hold_ar = 1'b0;
    while (arvalid === 1'b1 && !arready) @(posedge clk);
    $display("  address taken %0d cycles after the fault, limit %0d", cycle - fault_at, resp_limit);
    wait_drained(label);
    u_memory.release_hung = 1'b0;
    wait_cycles(resp_limit + 100);
    if (fault_count[fault_bit] != 1)
      error($sformatf("%s: fault bit %0d raised %0d times", label, fault_bit, fault_count[fault_bit]
            ));
    if (fault_count[FLT_READ_ORDER] != (kind == ODD_HANG ? 0 : 1))
      error($sformatf("%s: READ_ORDER raised %0d times", label, fault_count[FLT_READ_ORDER]));
    if (read_error_count != (kind == ODD_HANG ? 1 : 0))
      error($sformatf("%s: read_error %0d times", label, read_error_count));
    $display("  beats of the waiting address answered up to cycle %0d, dropped in the quiet wait",
             last_beat_cycle - frame_start_cycle);
  endtask

  task automatic test_held_address();
    load_case(3);
    held_address_frame("time-out with an address held, hung burst dropped by the memory", ODD_HANG,
                       0);
    recover("time-out with an address held");
    held_address_frame("time-out with an address held, hung burst answered late", ODD_HANG, 1);
    recover("time-out with an address held and late beats");
    held_address_frame("RLAST early with an address held", ODD_LAST_EARLY, 2);
    recover("RLAST early with an address held");
    load_case(5);
    held_address_frame("time-out with an address held, 3840-pixel rows", ODD_HANG, 0);
    recover("time-out with an address held, 3840-pixel rows");
  endtask

  // RLAST early and late and stray beats
  task automatic test_order();
    load_case(3);
    order_frame("RLAST one beat early", ODD_LAST_EARLY,
                case_base[Y] + AXI_ADDR_W'(2) * case_stride[Y]);
    recover("RLAST one beat early");
    order_frame("RLAST one beat late", ODD_LAST_LATE,
                case_base[UV] + AXI_ADDR_W'(1) * case_stride[UV]);
    recover("RLAST one beat late");

    // Hold the rows back so that nothing is outstanding in mid-frame
    $display("stray beat in mid-frame");
    clear_outcomes();
    allowed_faults = FAULT_W'(1) << FLT_READ_ORDER;
    commit_case();
    expect_case(1'b0);
    start_frame(1'b1, case_crc[Y], case_crc[UV], 2, 1);
    while (next_row[Y] != 2 || next_row[UV] != 1 || u_memory.pending() != 0) @(posedge clk);
    wait_cycles(20);
    u_memory.stray(1);
    wait_fault(FLT_READ_ORDER, "stray beat in mid-frame");
    wait_cycles(4);
    if (fault_count[FLT_READ_ORDER] != 1)
      error($sformatf(
            "stray beat in mid-frame: FLT_READ_ORDER raised %0d times", fault_count[FLT_READ_ORDER]
            ));
    recover("stray beat in mid-frame");

    order_frame("stray beat between frames", ODD_NONE, '0);
    recover("stray beat between frames");
  endtask

  // Random frames, traffic and misbehaviour, each checked as its directed test does
  task automatic test_random();
    int unsigned frames;
    int unsigned latencies[5] = '{1, 8, 40, 150, 300};
    int unsigned drops[3] = '{0, 15, 40};
    int unsigned readies[3] = '{100, 70, 25};
    int unsigned small_cases[6] = '{0, 1, 2, 3, 6, 6};
    int unsigned large_cases[3] = '{4, 5, 7};
    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    for (int frame = 0; frame < int'(frames); frame++) begin
      int unsigned scenario;
      int unsigned plane;
      string label;
      load_case(draw(10) < 8 ? small_cases[draw(6)] : large_cases[draw(3)]);
      u_memory.exokay_percent = draw(2) * 20;
      u_memory.random_rid = 1'(draw(2));
      set_traffic(latencies[draw(5)], draw(2) * 20, drops[draw(3)], readies[draw(3)]);
      scenario = draw(12);
      plane = draw(2);
      label = $sformatf(
          "frame %0d, latency %0d, drops %0d%%, ready %0d%%",
          frame,
          u_memory.latency,
          u_memory.r_drop_percent,
          u_y_sink.ready_percent
      );
      case (scenario)
        5:
        rows_frame({label, ", rows answered one by one"}, draw(plane_rows[Y]), draw(plane_rows[UV]),
                   20 + draw(300), 1'b0);
        6: begin
          $display("%s, flushed", label);
          clear_outcomes();
          allowed_faults = '0;
          commit_case();
          expect_case(1'b0);
          start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
          wait_cycles(1 + draw(1500));
          pulse_flush();
          wait_cycles(2);
        end
        7: begin
          error_frame({label, ", bus error"}, random_beat(plane), 1'(draw(2)));
          abort_frame(label);
        end
        8: begin
          order_frame({label, ", misplaced RLAST"}, draw(2) ? ODD_LAST_LATE : ODD_LAST_EARLY,
                      random_beat(plane));
          abort_frame(label);
        end
        9: begin
          timeout_frame({label, ", overdue burst"}, random_beat(plane), 1'(draw(2)));
          abort_frame(label);
        end
        10: begin
          logic [7:0] original;
          original = u_memory.peek(tamper_addr);
          u_memory.poke(tamper_addr, tamper_value);
          clean_frame({label, ", changed byte"}, 1'b1);
          u_memory.poke(tamper_addr, original);
        end
        11: begin
          $display("%s, without a reference", label);
          clear_outcomes();
          u_y_sink.expect_nothing();
          u_uv_sink.expect_nothing();
          start_frame(1'b0, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
          wait_cycles(500);
          if (ref_done_count != 0) error("ref_done on a frame without a reference");
        end
        default: clean_frame(label);
      endcase
      u_memory.cancel_orders();
    end
    set_traffic(30, 30, 30, 70);
    load_case(0);
    clean_frame("last frame");
  endtask

  // Stray beats after reset, a start in the first cycle after it, and a reset in mid-frame
  task automatic test_reset();
    load_case(1);
    commit_case();
    expect_case(1'b0);
    clear_outcomes();
    $display("start in the first cycle after reset, with stray beats");
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV], 1'b1);
    finish_frame("first frame after reset", 1'b0);
    if (u_memory.stray_sent != 6)
      error($sformatf("%0d stray beats sent, 6 planned", u_memory.stray_sent));

    load_case(5);
    $display("reset in mid-frame with bursts outstanding");
    clear_outcomes();
    commit_case();
    expect_case(1'b0);
    u_memory.latency = 120;
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
    while (u_memory.read_outstanding < 8) @(posedge clk);
    $display("  reset with %0d bursts outstanding in cycle %0d", u_memory.read_outstanding,
             cycle - frame_start_cycle);
    @(negedge clk);
    rst = 1'b1;
    reads_open = 1'b0;
    closed_by = "reset";
    u_y_sink.compare_enable = 1'b0;
    u_uv_sink.compare_enable = 1'b0;
    wait_cycles(4);
    load_case(1);
    commit_case();
    expect_case(1'b0);
    clear_outcomes();
    start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV], 1'b1);
    finish_frame("frame started in the first cycle after a mid-frame reset", 1'b0);
    $display("  first burst of the new frame %0d cycles after its start",
             first_ar_cycle - frame_start_cycle);
  endtask

  // Flush with bursts outstanding and start a frame of another format at once, then flush at random points and
  // while an address waits for ARREADY
  task automatic test_flush();
    for (int variant = 0; variant < 14; variant++) begin
      longint unsigned beats_at_flush;
      int unsigned old_case;
      int unsigned new_case;
      if (variant < 2) begin
        old_case = variant ? 4 : 5;
        new_case = variant ? 5 : 4;
        set_traffic(150, 0, 30, 70);
      end else begin
        old_case = draw(4);
        new_case = draw(4);
        set_traffic(30, 30, 30, 70);
      end
      load_case(old_case);
      clear_outcomes();
      allowed_faults = '0;
      commit_case();
      expect_case(1'b0);
      start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
      if (variant < 2) begin
        while (u_memory.read_outstanding < 10 || u_y_sink.taken < 100) @(posedge clk);
      end else if (variant < 10) begin
        wait_cycles(1 + draw(700));
      end else begin
        while (bursts_seen[Y] + bursts_seen[UV] < 2 + draw(20)) @(posedge clk);
        @(negedge clk);
        u_memory.hold_ar = 1'b1;
        wait_cycles(3);
        $display("flush with an address waiting for ARREADY");
      end
      $display("flush %0d cycles after the start with %0d bursts outstanding, %0d luma beats taken",
               cycle - frame_start_cycle, u_memory.read_outstanding, u_y_sink.taken);
      pulse_flush();
      beats_at_flush = u_memory.r_count;
      if (u_memory.hold_ar) begin
        wait_cycles(5);
        @(negedge clk);
        u_memory.hold_ar = 1'b0;
      end
      wait_cycles(2);
      @(negedge clk);
      expect_empty = 1'b1;
      if (ref_done_count != 0 && variant < 2) error("ref_done on a flushed frame");
      load_case(new_case);
      clean_frame("frame after the flush");
      $display("  first burst %0d cycles after the start, %0d beats of the flushed frame dropped",
               first_ar_cycle - frame_start_cycle, first_ar_beats - beats_at_flush);
    end
  endtask

  // Start a frame with a reference in the cycle of a flush, as a frame abort in the cycle of the start gives it,
  // with the engine idle and with bursts of an earlier frame outstanding. The streams are not taken, as in the
  // block, where the filter is flushed too.
  task automatic test_flush_start();
    for (int variant = 0; variant < 6; variant++) begin
      bit behind;
      string label;
      behind = (variant % 2 == 1);
      label  = behind ? "start with a flush behind a frame's bursts" : "start with a flush";
      load_case(draw(4));
      clear_outcomes();
      allowed_faults = '0;
      set_traffic(behind ? 150 : 30, 30, 30, 70);
      commit_case();

      // Let the earlier frame issue the bursts of its first rows, then wait until no address is presented, so
      // that every address after the start is the new frame's
      if (behind) begin
        int unsigned still;
        expect_case(1'b0);
        start_frame(1'b1, case_crc[Y], case_crc[UV], 1, 1);
        still = 0;
        while (u_memory.read_outstanding < 2 || still < 8) begin
          @(posedge clk);
          still = (arvalid === 1'b1) ? 0 : still + 1;
        end
      end
      $display("%s, %0d bursts outstanding", label, u_memory.read_outstanding);
      u_y_sink.ready_percent  = 0;
      u_uv_sink.ready_percent = 0;
      fork
        start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
        begin
          @(negedge clk);
          flush = 1'b1;
          @(negedge clk);
          flush = 1'b0;
        end
      join

      // Check that the aborted frame never reads and leaves the engine idle
      reads_open   = 1'b0;
      closed_cycle = cycle;
      closed_by    = "flush in the start cycle";
      u_y_sink.expect_nothing();
      u_uv_sink.expect_nothing();
      wait_drained(label);
      wait_cycles(50);
      if (busy !== 1'b0 || y_ref.valid !== 1'b0 || uv_ref.valid !== 1'b0)
        error($sformatf(
              "%s: busy %b, y_ref.valid %b, uv_ref.valid %b after the outstanding bursts",
              label,
              busy,
              y_ref.valid,
              uv_ref.valid
              ));
      if (ref_done_count != 0) error($sformatf("%s: ref_done %0d times", label, ref_done_count));
      $display("  checked %0d cycles after the start", cycle - frame_start_cycle);

      set_traffic(30, 30, 30, 70);
      wait_cycles(20);
      load_case(draw(4));
      clean_frame({label, ", next frame"});
    end
  endtask

  // Single and double flips at every bit of a range of both FIFOs' codewords
  task automatic test_inject();
    int unsigned first_bit;
    int unsigned last_bit;
    if (!$value$plusargs("first_bit=%d", first_bit)) first_bit = 0;
    if (!$value$plusargs("last_bit=%d", last_bit) || last_bit >= CODE_W) last_bit = CODE_W - 1;
    $display("flips of bits %0d to %0d of the %0d-bit low codeword", first_bit, last_bit, CODE_W);
    load_case(0);
    u_y_sink.ready_percent = 100;
    u_uv_sink.ready_percent = 100;
    quiet_frames = 1'b1;
    for (int plane = 0; plane < 2; plane++)
      for (int double_flip = 0; double_flip < 2; double_flip++) begin
        inj_target_e target;
        string missed;
        int unsigned failures;
        target   = plane ? INJ_TNR_UV_FIFO : INJ_TNR_Y_FIFO;
        missed   = "";
        failures = 0;
        for (
            int bit_index = first_bit; bit_index + double_flip <= int'(last_bit); bit_index++
        ) begin
          int unsigned errors_before;
          string label;
          label = $sformatf(
              "%s flip of bit %0d in target %0d",
              double_flip ? "double" : "single",
              bit_index,
              target
          );
          errors_before = error_count;
          u_injection.restart();
          u_injection.arm(target, bit_index, 1'(double_flip));
          if (!double_flip) begin
            clean_frame(label);
            if (corrected_total != 1)
              error($sformatf("%s: %0d corrections, expected 1", label, corrected_total));
          end else begin
            clear_outcomes();
            allowed_faults = FAULT_W'(1) << FLT_ECC_DATA;
            commit_case();
            expect_case(1'b0);

            // The damaged word may reach the stream before the frame abort, so count differences without failing
            if (plane) begin
              u_uv_sink.compare_enable = 1'b0;
              u_uv_sink.count_quietly  = 1'b1;
            end else begin
              u_y_sink.compare_enable = 1'b0;
              u_y_sink.count_quietly  = 1'b1;
            end
            start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);
            wait_fault_or_end(FLT_ECC_DATA);
            if (fault_count[FLT_ECC_DATA] != 1)
              error($sformatf(
                    "%s: FLT_ECC_DATA raised %0d times, %0d corrections, %0d beats differ from the model",
                    label,
                    fault_count[FLT_ECC_DATA],
                    corrected_total,
                    plane ? u_uv_sink.quiet_mismatches : u_y_sink.quiet_mismatches
                    ));
            wait_cycles(8);
            pulse_flush();
          end
          u_injection.check(label, 1);
          u_injection.disarm();
          if (error_count != errors_before) begin
            failures++;
            missed = {missed, $sformatf(" %0d", bit_index)};
          end
        end
        $display("%s flips in target %0d: %0d bits failed%s", double_flip ? "double" : "single",
                 target, failures, failures != 0 ? {", at", missed} : "");
        clean_frame($sformatf("target %0d, frame after the flips", target));
      end
    quiet_frames = 1'b0;
  endtask

  // Full rate: pop one beat a clock from the first fill on, never finding a stream empty in mid-row
  task automatic test_full_rate();
    int unsigned misses[2];
    int unsigned still;
    longint unsigned fill_cycle;
    longint unsigned last_in;
    for (int variant = 0; variant < 2; variant++) begin
      load_case(variant ? 4 : 5);
      clear_outcomes();
      allowed_faults = '0;
      commit_case();
      expect_case(1'b0);
      set_traffic(300, 0, 25, 100);
      u_y_sink.paced = 1'b1;
      u_uv_sink.paced = 1'b1;
      misses[Y] = 0;
      misses[UV] = 0;
      start_frame(1'b1, case_crc[Y], case_crc[UV], plane_rows[Y], plane_rows[UV]);

      // Wait for the first fill: nothing outstanding and no new beat for a while
      still   = 0;
      last_in = 0;
      while (still < 200) begin
        @(posedge clk);
        if (bytes_in[Y] + bytes_in[UV] != last_in || u_memory.pending() != 0 || bytes_in[Y] == 0)
          still = 0;
        else still++;
        last_in = bytes_in[Y] + bytes_in[UV];
      end
      fill_cycle = cycle - frame_start_cycle;
      $display("  FIFOs filled after %0d cycles: %0d luma and %0d chroma entries", fill_cycle,
               level_peak[Y], level_peak[UV]);

      // Pop row by row, chroma with the odd luma rows, three idle cycles between rows
      for (int row = 0; row < int'(case_height); row++) begin
        int unsigned left[2];
        left[Y]  = case_width / 2;
        left[UV] = (row % 2 == 1) ? case_width / 2 : 0;
        while (!(y_ref.valid && (left[UV] == 0 || uv_ref.valid))) @(posedge clk);
        @(negedge clk);
        u_y_sink.paced_ready  = 1'b1;
        u_uv_sink.paced_ready = left[UV] != 0;
        while (left[Y] != 0 || left[UV] != 0) begin
          @(posedge clk);
          if (u_y_sink.paced_ready) begin
            if (y_ref.valid) left[Y]--;
            else misses[Y]++;
          end
          if (u_uv_sink.paced_ready) begin
            if (uv_ref.valid) left[UV]--;
            else misses[UV]++;
          end
          @(negedge clk);
          u_y_sink.paced_ready  = left[Y] != 0;
          u_uv_sink.paced_ready = left[UV] != 0;
        end
        wait_cycles(3);
      end
      finish_frame($sformatf("full rate, case %0d", case_index), 1'b0);
      $display(
          "  FIFO peak %0d luma and %0d chroma entries of %0d, %0d cycles from the first fill to the end",
          level_peak[Y], level_peak[UV], FIFO_BEATS,
          ref_done_cycle - frame_start_cycle - fill_cycle);
      $display("  empty in mid-row: luma %0d cycles, chroma %0d cycles", misses[Y], misses[UV]);
      if (misses[Y] != 0) error($sformatf("y_ref empty in mid-row in %0d cycles", misses[Y]));
      if (misses[UV] != 0) error($sformatf("uv_ref empty in mid-row in %0d cycles", misses[UV]));
      u_y_sink.paced  = 1'b0;
      u_uv_sink.paced = 1'b0;
    end
  endtask

  initial begin
    int unsigned cases_available;
    logic [31:0] count_word[1];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "clean";
    if (!$value$plusargs("vectors=%s", vectors)) vectors = "build/vectors/tnr_unit_fetch";
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 4000000;
    trace = $test$plusargs("trace");
    $readmemh({vectors, "/cases.hex"}, count_word);
    cases_available = int'(count_word[0]);
    if (!$value$plusargs("cases=%d", case_limit) || case_limit > cases_available)
      case_limit = cases_available;
    random_state = seed_state(seed, 1);
    u_memory.set_seed(seed);
    u_y_sink.set_seed(seed, 3);
    u_uv_sink.set_seed(seed, 4);
    $display("fetch engine test %s, seed %0d, vectors %s", mode, seed, vectors);

    geom = '0;
    format = FMT_NV12;
    y_stride = '0;
    uv_stride = '0;
    resp_limit = 16'd200;
    flush = 1'b0;
    link.start = 1'b0;
    link.use_ref = 1'b0;
    link.y_base = '0;
    link.uv_base = '0;
    link.crc_y = '0;
    link.crc_uv = '0;
    link.y_rows_ok = '0;
    link.uv_rows_ok = '0;
    u_injection.clear();
    for (int index = 0; index < FAULT_W; index++) fault_count[index] = 0;
    for (int plane = 0; plane < 2; plane++) begin
      bytes_in[plane]   = 0;
      bytes_out[plane]  = 0;
      next_row[plane]   = 0;
      plane_rows[plane] = 0;
    end
    set_traffic(30, 30, 30, 70);

    // Hold the reset, which the reset test releases with the first frame's start
    if (mode == "full_rate") resp_limit = 16'd2000;

    // Keep the wait long enough for the streams to run dry inside it
    if (mode == "order" || mode == "timeout" || mode == "held_address") resp_limit = 16'd3000;
    if (mode == "random") resp_limit = 16'd700;
    if (mode == "reset") begin
      u_memory.r_drop_percent = 60;
      u_memory.stray(6);
    end
    repeat (6) @(posedge clk);
    if (mode != "reset") begin
      @(negedge clk);
      rst = 1'b0;
    end

    case (mode)
      "clean": test_clean();
      "crc": test_crc();
      "rows": test_rows();
      "errors": test_errors();
      "timeout": test_timeout();
      "held_address": test_held_address();
      "link": test_link();
      "order": test_order();
      "reset": test_reset();
      "flush": test_flush();
      "flush_start": test_flush_start();
      "inject": test_inject();
      "full_rate": test_full_rate();
      "random": test_random();
      default: $fatal(1, "unknown mode %s", mode);
    endcase

    wait_cycles(20);
    $display(
        "%0d bursts, %0d beats, %0d at most outstanding, %0d stray beats, %0d reads outside the planes, %0d cycles",
        u_memory.ar_count, u_memory.r_count, u_memory.max_read_outstanding, u_memory.stray_sent,
        u_memory.unloaded_reads, cycle);
    if (u_memory.unloaded_reads != 0) error("reads outside the loaded planes");
    if (error_count + u_injection.errors + u_y_sink.suppressed + u_uv_sink.suppressed == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors",
               error_count + u_injection.errors + u_y_sink.suppressed + u_uv_sink.suppressed);
      $fatal(1, "fetch engine test failed");
    end
    $finish;
  end

endmodule
