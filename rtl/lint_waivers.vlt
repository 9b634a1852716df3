`verilator_config

// The safety manager takes its committed fields from the register block
// over klt_ctl_if
lint_off -rule UNUSEDSIGNAL -file "*rtl/klt_isp.sv" -match "*'cfg'\[105:0\]*"

// The sequencer times a frame from its grant, so frame_start is read only by
// the unit testbenches and the safety proof
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/klt_seq_if.sv" -match "*'frame_start'*"

// The sequencer waits on descriptors and records, never on the DMA draining
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/klt_desc_if.sv" -match "*'idle'*"

// abort is the name the specification gives; no C++ model is built from
// this interface
lint_off -rule SYMRSVDWORD -file "*rtl/common/klt_desc_if.sv" -match "*'abort'*"

// Read by the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/cdiff/klt_cdiff.sv" -match "*'w2_tail_blocked'*"

// Case numbers read by the unit testbench for its case coverage
lint_off -rule UNUSEDSIGNAL -file "*rtl/cdiff/klt_cdiff_pass1.sv" -match "*'est_case'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cdiff/klt_cdiff_pass2.sv" -match "*'red_case'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/cdiff/klt_cdiff_pass2.sv" -match "*'blue_case'*"
