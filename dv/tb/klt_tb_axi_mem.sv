// AXI4 memory model

`timescale 1ns / 1ps

package klt_tb_axi_read_pkg;

  // Misbehaviour of one read burst
  typedef enum int {
    ODD_NONE,
    ODD_SLVERR,
    ODD_DECERR,
    ODD_LAST_EARLY,
    ODD_LAST_LATE,
    ODD_HANG
  } oddity_e;

endpackage

module klt_tb_axi_mem
  import klt_tb_pkg::*;
  import klt_tb_axi_read_pkg::*;
#(
    // Edges after rst_n rises at which the read port still shows reset
    parameter int unsigned RESET_LAG = 2
) (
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
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam logic [127:0] ERROR_DATA = {4{32'hDEAD_BEEF}};
  localparam int unsigned NO_TAG = 32'hFFFF_FFFF;
  localparam logic [1:0] RESP_EXOKAY = 2'd1;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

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

  // Stored beat, with the cycle and response of the write answer that
  // last covered it (NEVER while no answer has come)
  typedef struct {
    logic [127:0]    data;
    longint unsigned answered;
    logic [1:0]      resp;
  } stored_t;

  typedef struct {
    logic [39:0] addr;
    oddity_e     kind;
  } order_t;

  typedef struct {
    int unsigned ordinal;
    oddity_e     kind;
  } ordinal_order_t;

  typedef struct {
    logic [39:0]     addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    oddity_e         kind;
    int unsigned     tag;
    bit              exokay;
  } read_burst_t;

  // Write knobs
  int unsigned aw_drop_percent = 0;
  int unsigned w_drop_percent = 0;
  int unsigned resp_latency = 1;
  int unsigned resp_jitter = 0;
  bit hold_b = 0;
  bit hold_one = 0;
  logic [39:0] hold_address = '0;
  bit keep_bytes = 1;
  error_t error_q[$];

  // Read knobs. The first beat of a burst is taken at the earliest
  // latency edges after the edge that takes its address (0 counts as 1).
  int unsigned latency = 20;
  int unsigned jitter = 0;
  int unsigned ar_drop_percent = 0;
  int unsigned ar_hold_cycles = 1;
  int unsigned r_drop_percent = 0;
  bit release_hung = 0;
  int unsigned hang_cycles = 0;
  bit hold_ar = 0;
  int unsigned exokay_percent = 0;
  bit random_rid = 0;
  int unsigned wait_window = 32;
  int unsigned wait_prints = 4;

  // Owner of the read bursts accepted from now on, shown with each beat
  int unsigned tag = 0;
  int unsigned shown_tag = NO_TAG;
  logic [39:0] shown_addr = '0;

  // The beat on R carries an error response or breaks the burst order
  logic shown_fault = 1'b0;

  // Memory in 16-byte beats, indexed by address bits [39:4]
  stored_t beats[logic [35:0]];

  // Write traffic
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

  // Read traffic
  order_t order_q[$];
  ordinal_order_t ordinal_q[$];
  read_burst_t burst_q[$];
  longint unsigned stray_cycle_q[$];
  int unsigned stray_waiting = 0;
  bit showing_stray = 1'b0;
  bit showing_timed_stray = 1'b0;
  int unsigned read_outstanding = 0;
  int unsigned max_read_outstanding = 0;
  int unsigned ar_count = 0;
  int unsigned r_count = 0;
  int unsigned reads_since_reset = 0;
  int unsigned stray_sent = 0;
  int unsigned unloaded_reads = 0;
  int unsigned order_errors = 0;
  int unsigned error_reads = 0;
  int unsigned waited_reads = 0;
  longint unsigned shortest_wait_gap = NEVER;
  longint unsigned busy_since = 0;

  longint unsigned cycle = 0;
  logic [31:0] random_state = 32'h0000_0002;
  logic [31:0] read_state = 32'h0000_0003;
  bit in_burst = 0;
  bit aw_waiting = 0;
  longint unsigned aw_first_cycle = 0;
  bit w_waiting = 0;
  logic [39:0] held_addr;
  logic [7:0] held_len;
  logic [128:0] held_w;
  bit ar_waiting = 0;
  longint unsigned ar_shown = 0;
  logic [52:0] held_ar;
  int unsigned ar_low_left = 0;
  int unsigned release_edges = 0;
  bit reset_seen = 0;
  bit was_low = 0;

  assign bid = 4'd0;

  initial begin
    arready = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rresp = RESP_OKAY;
    rlast = 1'b0;
    rid = 4'd0;
  end

  task automatic set_seed(input int unsigned seed);
    random_state = seed_state(seed, 2);
    read_state   = seed_state(seed, 7);
  endtask

  // ------------------------------------------------------------------
  // Memory contents

  function automatic logic [7:0] read_byte(input logic [39:0] addr);
    if (!beats.exists(addr[39:4])) return 8'h00;
    return beats[addr[39:4]].data[8*addr[3:0]+:8];
  endfunction

  function automatic bit written(input logic [39:0] addr);
    return beats.exists(addr[39:4]);
  endfunction

  // Store one beat as another master would, answered at once
  function automatic void store_beat(input logic [39:0] addr, input logic [127:0] data);
    beats[addr[39:4]] = '{data: data, answered: 0, resp: RESP_OKAY};
  endfunction

  // Load lines of address and 16-byte beat, and return how many were read
  function automatic int load(input string file_name);
    int file;
    int count;
    logic [39:0] addr;
    logic [127:0] data;
    file = $fopen(file_name, "r");
    if (file == 0) return -1;
    count = 0;
    while ($fscanf(
        file, "%h %h\n", addr, data
    ) == 2) begin
      store_beat(addr, data);
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  function automatic void clear();
    beats.delete();
  endfunction

  // Beat at an address; one never written reads as a pattern of its address
  function automatic logic [127:0] read_beat(input logic [39:0] addr);
    if (beats.exists(addr[39:4])) return beats[addr[39:4]].data;
    unloaded_reads++;
    return {4{addr[31:4], 4'hA}};
  endfunction

  function automatic logic [7:0] peek(input logic [39:0] addr);
    logic [127:0] word;
    word = read_beat({addr[39:4], 4'd0});
    return word[8*addr[3:0]+:8];
  endfunction

  // Change one stored byte, as another master writing between two frames would
  function automatic void poke(input logic [39:0] addr, input logic [7:0] value);
    logic [127:0] word;
    word = read_beat({addr[39:4], 4'd0});
    word[8*addr[3:0]+:8] = value;
    if (beats.exists(addr[39:4])) beats[addr[39:4]].data = word;
    else store_beat({addr[39:4], 4'd0}, word);
  endfunction

  // ------------------------------------------------------------------
  // Write channel

  // Answer the write burst that covers an address with an error, once
  task automatic inject_error(input logic [39:0] addr, input logic [1:0] resp);
    error_q.push_back('{addr: addr, resp: resp});
  endtask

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
          beats[head.addr[39:4]+36'(index)] = '{
              data: one_beat.data,
              answered: NEVER,
              resp: RESP_OKAY
          };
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

  // Withhold the response at the head while hold_one is set and its burst
  // covers hold_address. Every later response waits behind it.
  function automatic bit head_withheld();
    return hold_one && hold_address >= pending_q[0].burst.addr &&
        hold_address < pending_q[0].burst.addr + 40'((pending_q[0].burst.len + 1) * BEAT_BYTES);
  endfunction

  // Note the answer on every stored beat of a burst
  function automatic void mark_answered(input burst_t burst);
    if (!keep_bytes) return;
    for (int index = 0; index <= int'(burst.len); index++) begin
      if (beats.exists(burst.addr[39:4] + 36'(index))) begin
        beats[burst.addr[39:4]+36'(index)].answered = cycle;
        beats[burst.addr[39:4]+36'(index)].resp = burst.resp;
      end
    end
  endfunction

  // ------------------------------------------------------------------
  // Read channel

  // Give the read burst that covers an address a misbehaviour, once
  function automatic void misbehave(input logic [39:0] addr, input oddity_e kind);
    order_q.push_back('{addr: addr, kind: kind});
  endfunction

  // Give the read burst with this ordinal since reset (0 the first) a
  // misbehaviour
  function automatic void misbehave_burst(input int unsigned ordinal, input oddity_e kind);
    ordinal_q.push_back('{ordinal: ordinal, kind: kind});
  endfunction

  function automatic void cancel_orders();
    order_q.delete();
    ordinal_q.delete();
  endfunction

  // Send beats with nothing outstanding, as soon as possible or from a cycle on
  function automatic void stray(input int unsigned count);
    stray_waiting += count;
  endfunction

  function automatic void stray_at(input longint unsigned when);
    int index;
    index = 0;
    while (index < stray_cycle_q.size() && stray_cycle_q[index] <= when) index++;
    stray_cycle_q.insert(index, when);
  endfunction

  // Drop every read burst not yet answered, as a memory reset would
  function automatic void forget();
    burst_q.delete();
    read_outstanding = 0;
    release_hung = 0;
  endfunction

  function automatic int unsigned pending();
    return burst_q.size();
  endfunction

  // Beats a burst sends, after its misbehaviour
  function automatic int unsigned beats_to_send(input read_burst_t burst);
    case (burst.kind)
      ODD_LAST_EARLY: return burst.beats - 1;
      ODD_LAST_LATE:  return burst.beats + 1;
      default:        return burst.beats;
    endcase
  endfunction

  function automatic bit overlaps(input logic [39:0] first_addr, input int unsigned first_beats,
                                  input logic [39:0] second_addr, input int unsigned second_beats);
    return first_addr < second_addr + 40'(second_beats * BEAT_BYTES) &&
        second_addr < first_addr + 40'(first_beats * BEAT_BYTES);
  endfunction

  // A read may not overtake a write of its bytes that is not yet answered,
  // and may not read bytes whose last write was answered with an error
  function automatic void check_order(input logic [39:0] addr, input int unsigned count);
    longint unsigned latest;
    foreach (address_q[index]) begin
      if (overlaps(addr, count, address_q[index].addr, int'(address_q[index].len) + 1)) begin
        order_errors++;
        tb_error($sformatf(
                 "axi read: burst at %h of %0d beats overlaps the write at %h, whose data is not all taken",
                 addr,
                 count,
                 address_q[index].addr
                 ));
      end
    end
    foreach (pending_q[index]) begin
      if (overlaps(
              addr, count, pending_q[index].burst.addr, int'(pending_q[index].burst.len) + 1
          )) begin
        order_errors++;
        tb_error($sformatf(
                 "axi read: burst at %h of %0d beats overlaps the write at %h, not yet answered",
                 addr,
                 count,
                 pending_q[index].burst.addr
                 ));
      end
    end

    // Note a read that followed the answer of its bytes closely
    latest = 0;
    for (int index = 0; index < int'(count); index++) begin
      if (beats.exists(addr[39:4] + 36'(index))) begin
        if (beats[addr[39:4]+36'(index)].resp[1]) begin
          error_reads++;
          tb_error($sformatf(
                   "axi read: burst at %h reads %h, whose write was answered with an error",
                   addr,
                   {
                     addr[39:4] + 36'(index), 4'd0
                   }
                   ));
        end
        if (beats[addr[39:4]+36'(index)].answered != NEVER &&
            beats[addr[39:4]+36'(index)].answered > latest)
          latest = beats[addr[39:4]+36'(index)].answered;
      end
    end
    if (latest != 0 && ar_shown >= latest && ar_shown - latest < shortest_wait_gap)
      shortest_wait_gap = ar_shown - latest;
    if (latest != 0 && ar_shown >= latest && ar_shown - latest <= wait_window) begin
      waited_reads++;
      if (waited_reads <= wait_prints)
        $display(
            "axi read: burst at %h shown %0d cycles after the write answer of its bytes",
            addr,
            ar_shown - latest
        );
    end
  endfunction

  // Check one address against the port rules and queue its burst
  function automatic void take_address();
    read_burst_t burst;
    if (arid !== 4'd0) tb_error($sformatf("axi read: ARID %0h is not 0", arid));
    if (arsize !== 3'd4) tb_error($sformatf("axi read: ARSIZE %0d is not 4", arsize));
    if (arburst !== 2'd1) tb_error($sformatf("axi read: ARBURST %0d is not INCR", arburst));
    if (arcache !== 4'b0011) tb_error($sformatf("axi read: ARCACHE %b is not 0011", arcache));
    if (arprot !== 3'b000) tb_error($sformatf("axi read: ARPROT %b is not 000", arprot));
    if (araddr[3:0] !== 4'd0)
      tb_error($sformatf("axi read: ARADDR %h is not 16-byte aligned", araddr));
    if (arlen > 8'd15) tb_error($sformatf("axi read: ARLEN %0d is over 15", arlen));
    if ({1'b0, araddr[11:0]} + 13'((arlen + 1) * BEAT_BYTES) > 13'h1000)
      tb_error($sformatf("axi read: burst at %h of %0d beats crosses 4 KB", araddr, arlen + 1));
    if (read_outstanding >= MAX_OUTSTANDING)
      tb_error($sformatf("axi read: address accepted with %0d bursts outstanding", read_outstanding
               ));
    check_order(araddr, int'(arlen) + 1);

    burst.addr = araddr;
    burst.beats = int'(arlen) + 1;
    burst.sent = 0;
    burst.due = cycle + (latency > 1 ? latency - 1 : 0) +
        (jitter != 0 ? next_random(read_state) % (jitter + 1) : 0);
    burst.kind = ODD_NONE;
    burst.tag = tag;
    burst.exokay = chance(read_state, exokay_percent);
    for (int index = 0; index < ordinal_q.size(); index++) begin
      if (ordinal_q[index].ordinal == reads_since_reset) begin
        burst.kind = ordinal_q[index].kind;
        ordinal_q.delete(index);
        break;
      end
    end
    if (burst.kind == ODD_NONE) begin
      for (int index = 0; index < order_q.size(); index++) begin
        if (order_q[index].addr >= araddr &&
            order_q[index].addr < araddr + 40'(burst.beats * BEAT_BYTES)) begin
          burst.kind = order_q[index].kind;
          order_q.delete(index);
          break;
        end
      end
    end

    // A one-beat burst cannot end early, so it ends late instead, which is the same fault
    if (burst.kind == ODD_LAST_EARLY && burst.beats < 2) burst.kind = ODD_LAST_LATE;

    // Withhold a hung burst until released, or for hang_cycles when that is set
    if (burst.kind == ODD_HANG && hang_cycles != 0) burst.due += hang_cycles;
    burst_q.push_back(burst);
    if (read_outstanding == 0) busy_since = cycle;
    read_outstanding++;
    ar_count++;
    reads_since_reset++;
    if (read_outstanding > max_read_outstanding) max_read_outstanding = read_outstanding;
  endfunction

  // Put the next beat of the head burst, or a stray beat, on R
  function automatic void offer_beat();
    read_burst_t burst;
    int unsigned total;
    logic [127:0] noise;
    showing_stray = 1'b0;
    showing_timed_stray = 1'b0;
    if (burst_q.size() != 0) begin
      burst = burst_q[0];
      if (burst.due > cycle || (burst.kind == ODD_HANG && !release_hung && hang_cycles == 0)) begin
        rvalid <= 1'b0;
        return;
      end
      total = beats_to_send(burst);
      rvalid <= 1'b1;
      shown_addr <= burst.addr + 40'(burst.sent * BEAT_BYTES);
      shown_tag <= (burst.sent < burst.beats) ? burst.tag : NO_TAG;
      if (random_rid) rid <= 4'(next_random(read_state));
      rlast <= (burst.sent == total - 1);
      shown_fault <= burst.kind inside {ODD_SLVERR, ODD_DECERR} ||
          (burst.kind == ODD_LAST_EARLY && burst.sent == total - 1) ||
          (burst.kind == ODD_LAST_LATE && burst.sent == burst.beats - 1);
      case (burst.kind)
        ODD_SLVERR: begin
          rresp <= RESP_SLVERR;
          rdata <= ERROR_DATA;
        end
        ODD_DECERR: begin
          rresp <= RESP_DECERR;
          rdata <= ERROR_DATA;
        end
        default: begin
          rresp <= burst.exokay ? RESP_EXOKAY : RESP_OKAY;
          if (burst.sent < burst.beats)
            rdata <= read_beat(burst.addr + 40'(burst.sent * BEAT_BYTES));
          else rdata <= ERROR_DATA;
        end
      endcase
    end else if (stray_waiting != 0 || (stray_cycle_q.size() != 0 && stray_cycle_q[0] <= cycle)) begin
      showing_stray = 1'b1;
      showing_timed_stray = stray_waiting == 0;
      rvalid <= 1'b1;
      shown_tag <= NO_TAG;
      shown_fault <= 1'b1;
      rlast <= 1'b1;
      rresp <= RESP_OKAY;
      for (int word = 0; word < 4; word++) noise[32*word+:32] = next_random(read_state);
      rdata <= noise;
    end else begin
      rvalid <= 1'b0;
    end
  endfunction

  // Retire the beat just taken
  function automatic void retire_beat();
    r_count++;
    if (showing_stray) begin
      if (showing_timed_stray) void'(stray_cycle_q.pop_front());
      else stray_waiting--;
      showing_stray = 1'b0;
      showing_timed_stray = 1'b0;
      stray_sent++;
      return;
    end
    if (burst_q.size() == 0) return;
    burst_q[0].sent++;
    if (burst_q[0].sent == beats_to_send(burst_q[0])) begin
      void'(burst_q.pop_front());
      read_outstanding--;
    end
  endfunction

  // Check the read port against the reset table: low in reset, RREADY
  // high from the first cycle after it. The first edge after the release
  // is not checked when the block leaves reset at once, because its value
  // depends on where the testbench released the reset.
  function automatic void check_read_reset();
    int unsigned edge_number;
    if (!reset_seen) return;
    edge_number = release_edges + 1;
    if ((!rst_n && was_low) || (rst_n && edge_number <= RESET_LAG)) begin
      if (arvalid !== 1'b0 || rready !== 1'b0)
        tb_error($sformatf("axi read: ARVALID %b or RREADY %b high in reset", arvalid, rready));
    end else if (rst_n && edge_number >= RESET_LAG + 1 && edge_number >= 2) begin
      if (rready !== 1'b1) tb_error($sformatf("axi read: RREADY %b out of reset", rready));
      if ($isunknown(arvalid)) tb_error("axi read: ARVALID unknown out of reset");
    end
  endfunction

  function automatic void report();
    $display("axi read: %0d bursts, %0d beats, at most %0d outstanding, %0d stray beats sent",
             ar_count, r_count, max_read_outstanding, stray_sent);
    $display("axi read: %0d bursts shown within %0d cycles of the write answer of their bytes",
             waited_reads, wait_window);
    if (shortest_wait_gap != NEVER)
      $display(
          "axi read: the closest burst shown %0d cycles after the write answer of its bytes",
          shortest_wait_gap
      );
    if (unloaded_reads != 0)
      $display("axi read: %0d beats read where nothing was written", unloaded_reads);
  endfunction

  // ------------------------------------------------------------------
  // Clocked behaviour

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Write channel, reset with the block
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
    end

    // Read channel. The memory is not reset with the block, so bursts taken
    // before a reset, also in the edge that starts it, are still answered.
    check_read_reset();
    if (!rst_n) begin
      release_edges = 0;
      reads_since_reset = 0;
    end else if (release_edges < RESET_LAG + 2) begin
      release_edges++;
    end
    if (rst_n && ar_waiting && (arvalid !== 1'b1 || {araddr, arlen, arsize, arburst} !== held_ar))
      tb_error($sformatf(
               "axi read: address %h changed or dropped while ARVALID waited", held_ar[52:13]));
    if (arvalid === 1'b1 && !ar_waiting) ar_shown = cycle;
    if (arvalid === 1'b1 && arready) take_address();
    ar_waiting = rst_n && arvalid === 1'b1 && !arready;
    held_ar = {araddr, arlen, arsize, arburst};

    if (rvalid && rready === 1'b1) retire_beat();
    if (!(rvalid && rready !== 1'b1)) begin
      if (chance(read_state, r_drop_percent)) begin
        rvalid <= 1'b0;
        showing_stray = 1'b0;
        showing_timed_stray = 1'b0;
      end else begin
        offer_beat();
      end
    end

    if (ar_low_left != 0) begin
      arready <= 1'b0;
      ar_low_left--;
    end else if (chance(read_state, ar_drop_percent)) begin
      arready <= 1'b0;
      ar_low_left = ar_hold_cycles > 1 ? ar_hold_cycles - 1 : 0;
    end else begin
      arready <= !hold_ar;
    end
    if (!rst_n) reset_seen = 1'b1;
    was_low = !rst_n;

    // Retire a write response after the reads of this edge have been
    // checked against it, because a read in the same edge could not see it
    if (rst_n && bvalid && bready) begin
      burst_t burst;
      burst = pending_q[0].burst;
      void'(pending_q.pop_front());
      burst.b_cycle = cycle;
      mark_answered(burst);
      done_q.push_back(burst);
      outstanding--;
      b_count++;
      if (burst.resp[1]) begin
        error_count++;
        last_error_cycle = cycle;
      end
    end

    // Offer the next response in order
    if (rst_n) begin
      if (pending_q.size() != 0 && ((bvalid && !bready) ||
          (pending_q[0].due <= cycle && !hold_b && !head_withheld()))) begin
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
