// AXI4 write slave memory model

`timescale 1ns / 1ps

module klt_tb_axi_mem
  import klt_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready
);

  localparam int unsigned MAX_OUTSTANDING = 16;

  typedef struct packed {
    logic [39:0]     addr;
    logic [7:0]      len;
    longint unsigned cycle;
  } address_t;

  typedef struct packed {
    logic [127:0] data;
    logic         last;
  } beat_t;

  typedef struct packed {
    longint unsigned due;
    burst_t          burst;
  } pending_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [1:0]  resp;
  } error_t;

  // Knobs
  int unsigned aw_drop_percent = 0;
  int unsigned w_drop_percent = 0;
  int unsigned resp_latency = 1;
  int unsigned resp_jitter = 0;
  bit hold_b = 0;
  bit keep_bytes = 1;
  error_t error_q[$];

  // Memory and traffic
  logic [7:0] memory[logic [39:0]];
  address_t address_q[$];
  beat_t beat_q[$];
  pending_t pending_q[$];
  burst_t done_q[$];
  int unsigned outstanding = 0;
  int unsigned aw_count = 0;
  int unsigned w_count = 0;
  int unsigned b_count = 0;
  int unsigned error_count = 0;
  int unsigned max_outstanding = 0;
  longint unsigned last_error_cycle = 0;

  longint unsigned cycle = 0;
  logic [31:0] random_state = 32'h0000_0002;
  bit in_burst = 0;
  bit aw_waiting = 0;
  longint unsigned aw_first_cycle = 0;
  bit w_waiting = 0;
  logic [39:0] held_addr;
  logic [7:0] held_len;
  logic [128:0] held_w;

  assign bid = 4'd0;

  task automatic set_seed(input int unsigned seed);
    random_state = seed_state(seed, 2);
  endtask

  // Answer the burst that covers an address with an error, once
  task automatic inject_error(input logic [39:0] addr, input logic [1:0] resp);
    error_q.push_back('{addr: addr, resp: resp});
  endtask

  function automatic logic [7:0] read_byte(input logic [39:0] addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function automatic bit written(input logic [39:0] addr);
    return memory.exists(addr);
  endfunction

  // Check one accepted address against the port rules
  function automatic void check_address();
    if (awid !== 4'd0) tb_error($sformatf("axi: AWID %0h is not 0", awid));
    if (awsize !== 3'd4) tb_error($sformatf("axi: AWSIZE %0d is not 4", awsize));
    if (awburst !== 2'd1) tb_error($sformatf("axi: AWBURST %0d is not INCR", awburst));
    if (awcache !== 4'b0011) tb_error($sformatf("axi: AWCACHE %b is not 0011", awcache));
    if (awprot !== 3'b000) tb_error($sformatf("axi: AWPROT %b is not 000", awprot));
    if (awaddr[3:0] !== 4'd0) tb_error($sformatf("axi: AWADDR %h is not 16-byte aligned", awaddr));
    if (awlen > 8'd15) tb_error($sformatf("axi: AWLEN %0d is over 15", awlen));
    if ({1'b0, awaddr[11:0]} + 13'((awlen + 1) * BEAT_BYTES) > 13'h1000)
      tb_error($sformatf("axi: burst at %h of %0d beats crosses 4 KB", awaddr, awlen + 1));
    if (outstanding >= MAX_OUTSTANDING)
      tb_error($sformatf("axi: address accepted with %0d bursts outstanding", outstanding));
  endfunction

  // Pair addresses with data in order, store the bytes and queue responses
  function automatic void pair_bursts();
    address_t head;
    beat_t one_beat;
    burst_t burst;
    logic [1:0] resp;
    while (address_q.size() != 0 && beat_q.size() > int'(address_q[0].len)) begin
      head = address_q.pop_front();
      burst = '0;
      burst.addr = head.addr;
      burst.len = head.len;
      burst.aw_cycle = head.cycle;
      for (int index = 0; index <= int'(head.len); index++) begin
        one_beat = beat_q.pop_front();
        if (one_beat.last !== (index == int'(head.len)))
          tb_error($sformatf(
                   "axi: WLAST is %b on beat %0d of %0d at %h",
                   one_beat.last,
                   index,
                   head.len + 1,
                   head.addr
                   ));
        burst.data[index] = one_beat.data;
        if (keep_bytes)
          for (int lane = 0; lane < int'(BEAT_BYTES); lane++)
          memory[head.addr+40'(index*BEAT_BYTES+lane)] = one_beat.data[8*lane+:8];
      end
      resp = RESP_OKAY;
      for (int index = 0; index < error_q.size(); index++) begin
        if (error_q[index].addr >= head.addr &&
            error_q[index].addr < head.addr + 40'((head.len + 1) * BEAT_BYTES)) begin
          resp = error_q[index].resp;
          error_q.delete(index);
          break;
        end
      end
      burst.resp = resp;
      pending_q.push_back('{
                          due:
                          cycle
                          +
                          resp_latency
                          + (
                          resp_jitter != 0 ? next_random(random_state) % (resp_jitter + 1) : 0
                          ),
                          burst: burst});
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'd0;
      address_q.delete();
      beat_q.delete();
      pending_q.delete();
      outstanding = 0;
      in_burst = 0;
      aw_waiting = 0;
      w_waiting = 0;
    end else begin
      if ($isunknown(awvalid) || $isunknown(wvalid) || $isunknown(bready))
        tb_error($sformatf("axi: unknown valid or ready out of reset"));

      // Check stability while valid
      if (aw_waiting && (awvalid !== 1'b1 || awaddr !== held_addr || awlen !== held_len))
        tb_error($sformatf("axi: AW changed or dropped before it was accepted"));
      if (w_waiting && (wvalid !== 1'b1 || {wlast, wdata} !== held_w))
        tb_error($sformatf("axi: W changed or dropped before it was accepted"));
      if (in_burst && wvalid !== 1'b1) tb_error($sformatf("axi: WVALID low inside a burst"));

      // Take the address
      if (awvalid && awready) begin
        check_address();
        address_q.push_back('{addr: awaddr, len: awlen,
                            cycle: aw_waiting ? aw_first_cycle : cycle});
        outstanding++;
        aw_count++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (awvalid && !awready && !aw_waiting) aw_first_cycle = cycle;
      aw_waiting = awvalid && !awready;
      held_addr  = awaddr;
      held_len   = awlen;

      // Take the data
      if (wvalid && wready) begin
        if (wstrb !== 16'hFFFF) tb_error($sformatf("axi: WSTRB %h is not all ones", wstrb));
        beat_q.push_back('{data: wdata, last: wlast});
        w_count++;
        in_burst = !wlast;
      end
      w_waiting = wvalid && !wready;
      held_w = {wlast, wdata};

      pair_bursts();

      // Retire a response
      if (bvalid && bready) begin
        burst_t burst;
        burst = pending_q[0].burst;
        void'(pending_q.pop_front());
        burst.b_cycle = cycle;
        done_q.push_back(burst);
        outstanding--;
        b_count++;
        if (burst.resp[1]) begin
          error_count++;
          last_error_cycle = cycle;
        end
      end

      // Offer the next response in order
      if (pending_q.size() != 0 && ((bvalid && !bready) || (pending_q[0].due <= cycle && !hold_b))) begin
        bvalid <= 1'b1;
        bresp  <= pending_q[0].burst.resp;
      end else begin
        bvalid <= 1'b0;
      end

      awready <= !chance(random_state, aw_drop_percent);
      wready  <= !chance(random_state, w_drop_percent);
    end
  end

endmodule
