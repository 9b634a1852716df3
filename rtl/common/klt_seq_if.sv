// Frame gating between the ingress and the sequencer

interface klt_seq_if;
  import klt_pkg::*;

  logic                run;
  logic                grant;
  logic                restart;
  logic                drop;
  logic                sof_waiting;
  logic                frame_start;
  logic                frame_end;
  logic                frame_abort;
  logic [        31:0] frame_count;
  logic [HEIGHT_W-1:0] line_count;
  logic                count_load;
  logic [        31:0] count_value;
  logic                test_start;
  logic                test_end;
  logic                test_running;
  logic [        31:0] test_dropped;

  modport ctrl(
      output run,
      output grant,
      output restart,
      output drop,
      output count_load,
      output count_value,
      output test_start,
      output test_end,
      input sof_waiting,
      input frame_start,
      input frame_end,
      input frame_abort,
      input frame_count,
      input line_count,
      input test_running,
      input test_dropped
  );
  modport ingress(
      input run,
      input grant,
      input restart,
      input drop,
      input count_load,
      input count_value,
      input test_start,
      input test_end,
      output sof_waiting,
      output frame_start,
      output frame_end,
      output frame_abort,
      output frame_count,
      output line_count,
      output test_running,
      output test_dropped
  );
endinterface
