// Testbench shared definitions

`timescale 1ns / 1ps

package klt_tb_pkg;

  // Direct register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CTRL = 16'h004;
  localparam logic [15:0] REG_STATUS = 16'h008;
  localparam logic [15:0] REG_FRAME_COUNT = 16'h00C;
  localparam logic [15:0] REG_CORR_COUNT = 16'h010;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h014;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h018;
  localparam logic [15:0] REG_FAULT_STATUS = 16'h020;
  localparam logic [15:0] REG_TEST_DROPPED = 16'h024;
  localparam logic [15:0] REG_WDG_SERVICE = 16'h028;
  localparam logic [15:0] REG_INJ_CTRL = 16'h030;

  // Configuration registers the tests touch by name
  localparam logic [15:0] REG_FRAME_SIZE = 16'h100;
  localparam logic [15:0] REG_BAYER = 16'h104;
  localparam logic [15:0] REG_COLOR_CTRL = 16'h430;
  localparam logic [15:0] REG_Y_BASE_LO = 16'h600;
  localparam logic [15:0] REG_STATS_BASE_LO = 16'h618;
  localparam logic [15:0] REG_DMA_CTRL = 16'h628;
  localparam logic [15:0] REG_RESP_LIMIT = 16'h62C;
  localparam logic [15:0] REG_PAIR_MASK = 16'h710;
  localparam logic [15:0] REG_GAMMA_BASE = 16'h8000;

  localparam logic [31:0] ID_VALUE = 32'h4B4C5449;

  // Register fields
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_COMMIT = 2;
  localparam int unsigned CTRL_TEST = 3;
  localparam int unsigned STATUS_RUNNING = 0;
  localparam int unsigned STATUS_BUSY = 1;
  localparam int unsigned STATUS_COMMITTED = 2;
  localparam int unsigned STATUS_INIT_BUSY = 3;
  localparam int unsigned STATUS_RECOVERING = 5;
  localparam int unsigned STATUS_FRAME_ACTIVE = 6;
  localparam int unsigned STATUS_TEST_PENDING = 8;
  localparam int unsigned STATUS_TEST_RUNNING = 9;
  localparam int unsigned IRQ_FRAME_DONE = 0;
  localparam int unsigned IRQ_FRAME_ABORTED = 1;
  localparam int unsigned IRQ_FAULT = 2;

  // Record status bits
  localparam int unsigned REC_ABORTED = 0;
  localparam int unsigned REC_BUS_ERROR = 1;
  localparam int unsigned REC_MALFORMED = 2;
  localparam int unsigned REC_RECOVERY = 3;
  localparam int unsigned REC_STATS = 4;
  localparam int unsigned REC_TEST_FRAME = 5;
  localparam int unsigned REC_TEST_FAILED = 6;

  // Reference bits of record word 0x18
  localparam int unsigned REC_GEOMETRY_WORD = 6;
  localparam int unsigned GEOM_REF_USED = 30;
  localparam int unsigned GEOM_REF_FAILED = 31;

  // Fault bits the testbench names
  localparam int unsigned FLT_TEST_FRAME_BIT = 11;
  localparam int unsigned FLT_REF_CRC_BIT = 12;
  localparam int unsigned FLT_READ_ORDER_BIT = 13;
  localparam int unsigned FAULT_BITS = 14;

  // INJ_CTRL kinds
  localparam int unsigned KIND_SINGLE = 0;
  localparam int unsigned KIND_DOUBLE = 1;
  localparam int unsigned KIND_COUNTER = 2;

  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned RECORD_LIMIT = 400000;
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned MAX_BURST = 16;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  // Sensor malformations
  typedef enum int {
    MAL_NONE,
    MAL_SHORT_LINE,
    MAL_LONG_LINE,
    MAL_NO_SOF,
    MAL_EARLY_SOF,
    MAL_STALL
  } malformation_e;

  // One completed write burst as the memory model saw it
  typedef struct packed {
    logic [39:0]        addr;
    logic [7:0]         len;
    logic [1:0]         resp;
    longint unsigned    aw_cycle;
    longint unsigned    b_cycle;
    logic [15:0][127:0] data;
  } burst_t;

  // Write channel watch: an address or beat with the cycle in which it was
  // first shown and the cycle in which it was taken
  typedef struct {
    logic [39:0] addr;
    int unsigned beats;
    longint unsigned shown;
    longint unsigned taken;
  } watch_address_t;

  typedef struct {
    logic [127:0] data;
    longint unsigned shown;
    longint unsigned taken;
  } watch_beat_t;

  typedef struct {
    watch_address_t address;
    watch_beat_t beat[MAX_BURST];
    bit record;
  } watch_burst_t;

  // A frame record as written, with the AW cycles of its burst
  typedef struct {
    logic [31:0] words[8];
    longint unsigned aw_shown;
    longint unsigned aw_taken;
  } record_t;

  // Every checker failure goes through here so that the end of a test can
  // tell whether anything failed
  int unsigned error_count = 0;

  function automatic void tb_error(input string message);
    error_count++;
    $error("%s", message);
  endfunction

  // Read a file of hex values, one a line; returns how many were read
  function automatic int read_hex(input string file_name, output logic [31:0] values[$]);
    int file;
    logic [31:0] value;
    values.delete();
    file = $fopen(file_name, "r");
    if (file == 0) return -1;
    while ($fscanf(file, "%h\n", value) == 1) values.push_back(value);
    $fclose(file);
    return values.size();
  endfunction

  // Names of the fault status bits, also the record's fault flags
  function automatic string fault_names(input logic [31:0] flags);
    string names[FAULT_BITS] = '{
        "EB_OVERFLOW",
        "MALFORMED",
        "ECC_DATA",
        "ECC_CONFIG",
        "ECC_STAGING",
        "BUS_ERROR",
        "BUS_TIMEOUT",
        "WATCHDOG",
        "PROGRESS",
        "COUNTER",
        "ECC_BACKUP",
        "TEST_FRAME",
        "REF_CRC",
        "READ_ORDER"
    };
    string text;
    text = "";
    for (int index = 0; index < 32; index++) begin
      if (!flags[index]) continue;
      if (text != "") text = {text, " "};
      if (index < int'(FAULT_BITS)) text = {text, names[index]};
      else text = {text, $sformatf("bit%0d", index)};
    end
    if (text == "") return "none";
    return text;
  endfunction

  function automatic string plane_name(input bit uv);
    if (uv) return "UV";
    return "Y";
  endfunction

  // Advance a xorshift32 state; every model draws from its own
  function automatic logic [31:0] next_random(inout logic [31:0] state);
    logic [31:0] x;
    x = (state == 32'd0) ? 32'h1234_5678 : state;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    state = x;
    return x;
  endfunction

  // Draw true with a probability given in percent
  function automatic bit chance(inout logic [31:0] state, input int unsigned percent);
    return (next_random(state) % 100) < percent;
  endfunction

  // Mix a seed and a stream number into a start state
  function automatic logic [31:0] seed_state(input int unsigned seed, input int unsigned stream);
    logic [31:0] x;
    x = seed * 32'h9E37_79B9 + stream * 32'h85EB_CA6B + 32'h2545_F491;
    void'(next_random(x));
    return x;
  endfunction

  // Update a reflected CRC-32 (zlib polynomial) with one byte; the caller
  // starts from 0xFFFFFFFF and inverts the result
  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] value);
    logic [31:0] c;
    c = crc ^ {24'd0, value};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
    end
    return c;
  endfunction

endpackage
