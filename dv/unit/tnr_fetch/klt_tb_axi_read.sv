// AXI4 read slave memory model

`timescale 1ns / 1ps

package klt_tb_axi_read_pkg;

  // Misbehaviour of one burst
  typedef enum int {
    ODD_NONE,
    ODD_SLVERR,
    ODD_DECERR,
    ODD_LAST_EARLY,
    ODD_LAST_LATE,
    ODD_HANG
  } oddity_e;

endpackage

module klt_tb_axi_read
  import klt_tb_pkg::*;
  import klt_tb_axi_read_pkg::*;
(
    input  logic         clk,
    input  logic         rst,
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

  typedef struct {
    logic [39:0] addr;
    oddity_e     kind;
  } order_t;

  typedef struct {
    logic [39:0]     addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    oddity_e         kind;
    int unsigned     tag;
    bit              exokay;
  } read_burst_t;

  // Knobs
  int unsigned latency = 20;
  int unsigned jitter = 0;
  int unsigned ar_drop_percent = 0;
  int unsigned r_drop_percent = 0;
  bit release_hung = 0;
  bit hold_ar = 0;
  int unsigned exokay_percent = 0;
  bit random_rid = 0;

  // Owner of the bursts accepted from now on, shown with each of their beats
  int unsigned tag = 0;
  int unsigned shown_tag = NO_TAG;
  logic [39:0] shown_addr = '0;

  // Memory in 16-byte beats, indexed by address bits [39:4]
  logic [127:0] beats[logic [35:0]];
  order_t order_q[$];
  read_burst_t burst_q[$];
  int unsigned stray_waiting = 0;
  bit showing_stray = 1'b0;

  // Counts
  int unsigned outstanding = 0;
  int unsigned max_outstanding = 0;
  int unsigned ar_count = 0;
  int unsigned r_count = 0;
  int unsigned stray_sent = 0;
  int unsigned unloaded_reads = 0;
  longint unsigned cycle = 0;
  longint unsigned busy_since = 0;

  logic [31:0] random_state = 32'h0000_0003;
  bit was_in_reset = 1'b0;
  bit ar_waiting = 1'b0;
  logic [39:0] held_addr;
  logic [7:0] held_len;
  logic [2:0] held_size;
  logic [1:0] held_burst;
  logic [9:0] held_rest;


  initial begin
    arready = 1'b0;
    rvalid = 1'b0;
    rdata = '0;
    rresp = RESP_OKAY;
    rlast = 1'b0;
    rid = 4'd0;
  end

  task automatic set_seed(input int unsigned seed);
    random_state = seed_state(seed, 7);
  endtask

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
      beats[addr[39:4]] = data;
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  function automatic void clear();
    beats.delete();
  endfunction

  function automatic logic [127:0] read_beat(input logic [39:0] addr);
    if (beats.exists(addr[39:4])) return beats[addr[39:4]];
    unloaded_reads++;
    return {4{addr[35:4], 4'hA}};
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
    beats[addr[39:4]] = word;
  endfunction

  // Give the burst that covers an address a misbehaviour, once
  function automatic void misbehave(input logic [39:0] addr, input oddity_e kind);
    order_q.push_back('{addr: addr, kind: kind});
  endfunction

  function automatic void cancel_orders();
    order_q.delete();
  endfunction

  // Send beats with nothing outstanding
  function automatic void stray(input int unsigned count);
    stray_waiting += count;
  endfunction

  // Drop every burst not yet answered, as a memory reset would
  function automatic void forget();
    burst_q.delete();
    outstanding  = 0;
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
    if (outstanding >= MAX_OUTSTANDING)
      tb_error($sformatf("axi read: address accepted with %0d bursts outstanding", outstanding));

    burst.addr = araddr;
    burst.beats = int'(arlen) + 1;
    burst.sent = 0;
    burst.due = cycle + latency + (jitter != 0 ? next_random(random_state) % (jitter + 1) : 0);
    burst.kind = ODD_NONE;
    burst.tag = tag;
    burst.exokay = chance(random_state, exokay_percent);
    for (int index = 0; index < order_q.size(); index++) begin
      if (order_q[index].addr >= araddr && order_q[index].addr < araddr + 40'(burst.beats * BEAT_BYTES)) begin
        burst.kind = order_q[index].kind;
        order_q.delete(index);
        break;
      end
    end
    // A one-beat burst cannot end early, so it ends late instead, which is the same fault
    if (burst.kind == ODD_LAST_EARLY && burst.beats < 2) burst.kind = ODD_LAST_LATE;
    burst_q.push_back(burst);
    if (outstanding == 0) busy_since = cycle;
    outstanding++;
    ar_count++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
  endfunction

  // Put the next beat of the head burst, or a stray beat, on R
  function automatic void offer_beat();
    read_burst_t burst;
    int unsigned total;
    showing_stray = 1'b0;
    if (burst_q.size() != 0) begin
      burst = burst_q[0];
      if (burst.due > cycle || (burst.kind == ODD_HANG && !release_hung)) begin
        rvalid <= 1'b0;
        return;
      end
      total = beats_to_send(burst);
      rvalid <= 1'b1;
      shown_addr <= burst.addr + 40'(burst.sent * BEAT_BYTES);
      shown_tag <= (burst.sent < burst.beats) ? burst.tag : NO_TAG;
      if (random_rid) rid <= 4'(next_random(random_state));
      rlast <= (burst.sent == total - 1);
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
    end else if (stray_waiting != 0) begin
      showing_stray = 1'b1;
      rvalid <= 1'b1;
      shown_tag <= NO_TAG;
      rlast <= 1'b1;
      rresp <= RESP_OKAY;
      rdata <= {
        next_random(random_state),
        next_random(random_state),
        next_random(random_state),
        next_random(random_state)
      };
    end else begin
      rvalid <= 1'b0;
    end
  endfunction

  // Retire the beat just taken
  function automatic void retire_beat();
    r_count++;
    if (showing_stray) begin
      showing_stray = 1'b0;
      stray_waiting--;
      stray_sent++;
      return;
    end
    if (burst_q.size() == 0) return;
    burst_q[0].sent++;
    if (burst_q[0].sent == beats_to_send(burst_q[0])) begin
      void'(burst_q.pop_front());
      outstanding--;
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Check the reset values once the reset has been seen for a full cycle
    if (rst && was_in_reset && (arvalid !== 1'b0 || rready !== 1'b0))
      tb_error($sformatf("axi read: ARVALID %b or RREADY %b high in reset", arvalid, rready));
    if (!rst && !was_in_reset && rready !== 1'b1)
      tb_error($sformatf("axi read: RREADY %b out of reset", rready));
    if (!rst && $isunknown(arvalid)) tb_error("axi read: ARVALID unknown out of reset");

    // Check that a waiting address holds
    if (!rst && ar_waiting &&
        (arvalid !== 1'b1 || araddr !== held_addr || arlen !== held_len || arsize !== held_size ||
         arburst !== held_burst || {arid, arcache, arprot} !== held_rest))
      tb_error($sformatf("axi read: address %h changed or dropped while ARVALID waited", held_addr
               ));

    // A burst taken in the edge that starts the reset is still answered
    if (arvalid === 1'b1 && arready) take_address();
    ar_waiting = !rst && arvalid === 1'b1 && !arready;
    held_addr  = araddr;
    held_len   = arlen;
    held_size  = arsize;
    held_burst = arburst;
    held_rest  = {arid, arcache, arprot};

    // Beats keep their order through the block's reset, because the memory is not reset with it
    if (rvalid && rready === 1'b1) retire_beat();
    if (!(rvalid && rready !== 1'b1)) begin
      if (chance(random_state, r_drop_percent)) begin
        rvalid <= 1'b0;
        showing_stray = 1'b0;
      end else begin
        offer_beat();
      end
    end

    arready <= !chance(random_state, ar_drop_percent) && !hold_ar;
    was_in_reset = rst;
  end

endmodule
