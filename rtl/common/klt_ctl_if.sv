// Control link between the register block and the safety manager

interface klt_ctl_if;
  import klt_pkg::*;

  // Host requests and commit state from the register block
  logic                      start;
  logic                      stop;
  logic                      hold;
  logic                      init_busy;
  logic                      commit_done;
  logic                      commit_failed;
  logic                      repair_done;
  logic                      wdg_service;
  logic                      test_request;
  logic        [        4:0] irq_clear;
  logic        [FAULT_W-1:0] fault_clear;
  logic        [        4:0] irq_enable;
  safety_cfg_t               safety_cfg;

  // Injection request and acknowledge
  logic                      inj_arm;
  logic        [        1:0] inj_kind;
  logic        [        7:0] inj_target;
  logic        [        7:0] inj_bit;
  logic                      inj_done;

  // Sequencer to the register block
  logic                      commit_allow;
  logic                      grant;
  logic                      repair;

  // Status kept by the safety manager
  logic                      running;
  logic                      recovering;
  logic                      frame_active;
  logic        [       31:0] frame_count;
  logic        [       31:0] corr_count;
  logic        [        4:0] irq_status;
  logic        [FAULT_W-1:0] fault_status;
  logic                      test_pending;
  logic                      test_running;
  logic        [       31:0] test_dropped;

  modport regs(
      output start,
      output stop,
      output hold,
      output init_busy,
      output commit_done,
      output commit_failed,
      output repair_done,
      output wdg_service,
      output test_request,
      output irq_clear,
      output fault_clear,
      output irq_enable,
      output safety_cfg,
      output inj_arm,
      output inj_kind,
      output inj_target,
      output inj_bit,
      input inj_done,
      input commit_allow,
      input grant,
      input repair,
      input running,
      input recovering,
      input frame_active,
      input frame_count,
      input corr_count,
      input irq_status,
      input fault_status,
      input test_pending,
      input test_running,
      input test_dropped
  );
  modport safety(
      input start,
      input stop,
      input hold,
      input init_busy,
      input commit_done,
      input commit_failed,
      input repair_done,
      input wdg_service,
      input test_request,
      input irq_clear,
      input fault_clear,
      input irq_enable,
      input safety_cfg,
      input inj_arm,
      input inj_kind,
      input inj_target,
      input inj_bit,
      output inj_done,
      output commit_allow,
      output grant,
      output repair,
      output running,
      output recovering,
      output frame_active,
      output frame_count,
      output corr_count,
      output irq_status,
      output fault_status,
      output test_pending,
      output test_running,
      output test_dropped
  );
endinterface
