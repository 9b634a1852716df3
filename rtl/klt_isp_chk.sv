// Block-level cover points

module klt_isp_chk
  import klt_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    rst,
    input logic                    s_axis_tvalid,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [            31:0] pwdata,
    input logic                    pready,
    input logic                    pslverr,
    input logic                    aw_take,
    input logic                    b_take,
    input logic                    grant,
    input logic [             1:0] bayer,
    input logic                    format,
    input logic [             1:0] exposures,
    input logic                    inj_arm,
    input logic [             1:0] inj_kind,
    input logic [INJ_TARGET_W-1:0] inj_target,
    input logic                    inj_applied,
    input logic                    commit_request,
    input logic                    commit_start,
    input logic                    commit_failed,
    input logic                    frame_active,
    input logic                    lock_refused
);

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = APB_ADDR_W'('h004);
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_COMMIT = 2;
  localparam int unsigned CTRL_TEST = 3;
  localparam int unsigned INJ_TARGETS = klt_regs_pkg::INJ_TARGETS;
  localparam logic [1:0] KIND_SINGLE = 2'd0;
  localparam logic [1:0] KIND_DOUBLE = 2'd1;

  logic write_done;
  logic ctrl_write;
  logic applied;
  logic rst_n_q;
  logic rst_q;
  logic grant_q;
  logic reset_edge;
  logic [4:0] outstanding_q;

  assign write_done = psel && penable && pready && pwrite;
  assign ctrl_write = write_done && paddr == ADDR_CTRL;
  assign applied = inj_arm && inj_applied;
  assign reset_edge = rst_n_q && !rst_n;

  // Follow the reset pin and the bursts on AXI
  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    rst_q   <= rst;
    grant_q <= grant && !rst;
    if (!rst_n || rst) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 5'(aw_take) - 5'(b_take);
    end
  end

  // Single and double flips applied in every target
  for (genvar target = 0; target < INJ_TARGETS; target++) begin : g_target
    c_inj_single :
    cover property (@(posedge clk) disable iff (rst)
        applied && inj_kind == KIND_SINGLE && inj_target == INJ_TARGET_W'(target));
    c_inj_double :
    cover property (@(posedge clk) disable iff (rst)
        applied && inj_kind == KIND_DOUBLE && inj_target == INJ_TARGET_W'(target));
  end

  // Every Bayer phase of a granted frame, in both formats
  for (genvar phase = 0; phase < 4; phase++) begin : g_phase
    c_phase_nv12 :
    cover property (@(posedge clk) disable iff (rst)
        grant_q && bayer == 2'(phase) && format == FMT_NV12);
    c_phase_p010 :
    cover property (@(posedge clk) disable iff (rst)
        grant_q && bayer == 2'(phase) && format == FMT_P010);
  end

  // Every exposure count of a granted frame
  logic [1:0] exposure_count;

  assign exposure_count = (exposures == 2'd0) ? 2'd1 : exposures;

  for (genvar count = 1; count <= MAX_EXPOSURES; count++) begin : g_exposures
    c_exposures :
    cover property (@(posedge clk) disable iff (rst) grant_q && exposure_count == 2'(count));
  end

  // Commit taken at once, after a drain, and cancelled
  logic commit_waiting_q;
  logic commit_drained_q;

  always_ff @(posedge clk) begin
    if (rst || commit_start) begin
      commit_waiting_q <= 1'b0;
      commit_drained_q <= 1'b0;
    end else begin
      if (commit_request) commit_waiting_q <= 1'b1;
      if ((commit_waiting_q || commit_request) && frame_active) commit_drained_q <= 1'b1;
    end
  end

  c_commit_at_once :
  cover property (@(posedge clk) disable iff (rst) commit_start && !commit_drained_q);
  c_commit_after_drain :
  cover property (@(posedge clk) disable iff (rst) commit_start && commit_drained_q);
  c_commit_cancelled :
  cover property (@(posedge clk) disable iff (rst) commit_failed);

  // Host writes that are refused
  c_lock_refused :
  cover property (@(posedge clk) disable iff (rst) lock_refused);
  c_start_refused :
  cover property (@(posedge clk) disable iff (rst) ctrl_write && pwdata[CTRL_START] && pslverr);

  // Requests that meet in one write or one cycle
  c_commit_with_start :
  cover property (@(posedge clk) disable iff (rst)
      ctrl_write && pwdata[CTRL_START] && pwdata[CTRL_COMMIT] && !pslverr);
  c_commit_with_start_refused :
  cover property (@(posedge clk) disable iff (rst)
      ctrl_write && pwdata[CTRL_START] && pwdata[CTRL_COMMIT] && pslverr);
  c_start_with_stop :
  cover property (@(posedge clk) disable iff (rst)
      ctrl_write && pwdata[CTRL_START] && pwdata[CTRL_STOP] && !pslverr);
  c_test_with_stop :
  cover property (@(posedge clk) disable iff (rst)
      ctrl_write && pwdata[CTRL_TEST] && pwdata[CTRL_STOP] && !pslverr);

  // Reset in the middle of traffic, and traffic right after it
  c_reset_sensor_beat :
  cover property (@(posedge clk) reset_edge && s_axis_tvalid);
  c_reset_apb_access :
  cover property (@(posedge clk) reset_edge && psel);
  c_reset_burst_outstanding :
  cover property (@(posedge clk) reset_edge && outstanding_q != '0);
  c_sensor_after_reset :
  cover property (@(posedge clk) rst_q && !rst && s_axis_tvalid);
  c_apb_after_reset :
  cover property (@(posedge clk) rst_q && !rst && psel);

endmodule
