// Safety controller model

`timescale 1ns / 1ps

module klt_tb_safety_mon
  import klt_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fault_p,
    input logic fault_n,
    input logic detect
);

  localparam int unsigned GIVE_UP = 100000;

  longint unsigned cycle = 0;
  int unsigned reset_edges = 0;
  bit seen_reset = 0;
  bit pending = 0;
  longint unsigned detect_cycle = 0;

  // Figures for the tests
  int unsigned measurements = 0;
  int unsigned unmeasured = 0;
  int unsigned last_latency = 0;
  int unsigned max_latency = 0;
  int unsigned invalid_states = 0;
  int unsigned rises = 0;
  int unsigned falls = 0;
  bit at_fault = 0;
  bit low_before = 0;

  // Pair held low after a flip that must be corrected
  bit hold_low = 0;
  longint unsigned hold_cycle = 0;
  longint unsigned held_cycles = 0;
  int unsigned hold_failures = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    low_before <= !rst_n;
    if (!rst_n) begin
      if (low_before && {fault_p, fault_n} !== 2'b10)
        tb_error($sformatf("safety: pair is %b%b in reset, expected 10", fault_p, fault_n));
      seen_reset <= 1'b1;
      reset_edges <= 0;
      pending <= 1'b0;
      at_fault <= 1'b1;
    end else if (seen_reset) begin
      if (reset_edges < 1000) reset_edges <= reset_edges + 1;

      // Check the rails
      if (reset_edges > 0 && reset_edges < 2 && {fault_p, fault_n} !== 2'b10)
        tb_error($sformatf("safety: pair is %b%b in reset, expected 10", fault_p, fault_n));
      if (reset_edges >= 2) begin
        if ($isunknown({fault_p, fault_n}) || fault_p === fault_n) begin
          invalid_states <= invalid_states + 1;
          tb_error($sformatf("safety: invalid rail state %b%b", fault_p, fault_n));
        end
        if (reset_edges == 2 && {fault_p, fault_n} !== 2'b01)
          tb_error($sformatf("safety: pair is %b%b in the first cycle after reset", fault_p, fault_n
                   ));
        if (fault_p === 1'b1 && !at_fault) rises <= rises + 1;
        if (fault_p === 1'b0 && at_fault && reset_edges > 2) falls <= falls + 1;
        at_fault <= (fault_p === 1'b1);
      end

      // Check the pair low while it is held
      if (hold_low && reset_edges >= 2) begin
        held_cycles <= cycle - hold_cycle + 1;
        if ({fault_p, fault_n} !== 2'b01) begin
          hold_failures <= hold_failures + 1;
          if (hold_failures < 10)
            tb_error($sformatf(
                     "safety: pair is %b%b %0d cycles after the flip, expected 01",
                     fault_p,
                     fault_n,
                     cycle - hold_cycle
                     ));
        end
      end

      // Measure detection to pair
      if (hold_low) begin
        pending <= 1'b0;
      end else if (pending && fault_p === 1'b1 && reset_edges >= 2) begin
        last_latency <= int'(cycle - detect_cycle);
        if (int'(cycle - detect_cycle) > max_latency) max_latency <= int'(cycle - detect_cycle);
        measurements <= measurements + 1;
        pending <= 1'b0;
        $display("safety: fault pair raised %0d cycles after the marked detection",
                 cycle - detect_cycle);
      end else if (pending && cycle - detect_cycle > GIVE_UP) begin
        tb_error($sformatf("safety: fault pair not raised %0d cycles after detection", GIVE_UP));
        pending <= 1'b0;
      end
      if (detect && reset_edges >= 2 && !hold_low) begin
        if (fault_p === 1'b1) begin
          unmeasured <= unmeasured + 1;
        end else if (!pending) begin
          pending <= 1'b1;
          detect_cycle <= cycle;
        end
      end
    end
  end

  // Expect the pair low from now to the end of the test. No detection is
  // timed meanwhile, because none may reach the pair.
  function automatic void expect_low();
    hold_low   = 1'b1;
    hold_cycle = cycle;
  endfunction

endmodule
