// Sensor stream model

`timescale 1ns / 1ps

module klt_tb_sensor
  import klt_tb_pkg::*;
#(
    parameter int unsigned MAX_PIXELS = 65536
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        tvalid,
    input  logic        tready,
    output logic [31:0] tdata,
    output logic [ 3:0] tkeep,
    output logic        tuser,
    output logic        tlast,
    output logic [ 1:0] tdest,
    output logic        mark
);

  logic [11:0] pixels[MAX_PIXELS];
  int unsigned width = 64;
  int unsigned height = 16;

  // Exposure index of the beats that send_frame drives
  logic [1:0] dest = 2'd0;

  // Timing knobs
  int unsigned line_blank = 8;
  int unsigned frame_blank_lines = 12;
  int unsigned frame_blank_cycles = 0;
  int unsigned gap_percent = 0;

  // Malformations of the next frame, -1 when off
  int short_line = -1;
  int unsigned short_pairs = 0;
  int long_line = -1;
  int truncate_line = -1;
  int stall_line = -1;
  int unsigned stall_cycles = 0;
  bit drop_sof = 0;

  logic [31:0] random_state = 32'h0000_0001;
  longint unsigned cycle = 0;
  longint unsigned mark_cycle = 0;
  int unsigned frames_sent = 0;
  int current_line = -1;
  int unsigned beats_sent = 0;
  int unsigned sofs_sent = 0;
  int unsigned sof_beats = 0;
  longint unsigned sof_cycle = 0;
  int unsigned reset_edges = 0;
  bit seen_reset = 0;
  bit low_before = 0;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tkeep  = 4'b1111;
    tuser  = 1'b0;
    tlast  = 1'b0;
    tdest  = 2'd0;
    mark   = 1'b0;
  end

  // Count cycles and mark sampled
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (mark) mark_cycle <= cycle;
    if (tvalid) beats_sent <= beats_sent + 1;
    if (tvalid && tuser) begin
      sofs_sent <= sofs_sent + 1;
      sof_beats <= beats_sent;
      sof_cycle <= cycle;
    end
  end

  // Check tready against the reset state; the edge that first sees rst_n low
  // is skipped because the port may fall before or after it
  always @(posedge clk) begin
    low_before <= !rst_n;
    if (!rst_n) begin
      if (low_before && tready !== 1'b0)
        tb_error($sformatf("sensor: s_axis_tready is %b in reset", tready));
      seen_reset  <= 1'b1;
      reset_edges <= 0;
    end else begin
      if (reset_edges < 1000) reset_edges <= reset_edges + 1;
      if (seen_reset && reset_edges >= 2 && tready !== 1'b1)
        tb_error($sformatf("sensor: s_axis_tready is %b out of reset", tready));
      if (seen_reset && reset_edges < 2 && reset_edges > 0 && tready !== 1'b0)
        tb_error($sformatf("sensor: s_axis_tready is %b in reset", tready));
    end
  end

  task automatic set_seed(input int unsigned seed);
    random_state = seed_state(seed, 1);
  endtask

  // Read a frame file, one 12-bit code a line; the last pixel is preset
  // unknown to tell a short file
  task automatic load_frame(input string file, input int unsigned frame_width,
                            input int unsigned frame_height);
    int unsigned count;
    count = frame_width * frame_height;
    if (count > MAX_PIXELS)
      $fatal(1, "sensor: frame %0dx%0d is larger than the model holds", frame_width, frame_height);
    width = frame_width;
    height = frame_height;
    pixels[count-1] = 'x;
    $readmemh(file, pixels, 0, count - 1);
    if ($isunknown(pixels[count-1])) $fatal(1, "sensor: %s does not hold %0d pixels", file, count);
  endtask

  task automatic clear_malformations();
    short_line = -1;
    short_pairs = 0;
    long_line = -1;
    truncate_line = -1;
    stall_line = -1;
    stall_cycles = 0;
    drop_sof = 0;
  endtask

  // Drive between edges with blocking assignments; two nonblocking writes
  // to one signal in one time step are not ordered alike in every simulator
  bit busy = 0;

  always @(negedge clk) begin
    if (!busy) begin
      tvalid = 1'b0;
      tuser  = 1'b0;
      tlast  = 1'b0;
      tdest  = 2'd0;
      mark   = 1'b0;
    end
  end

  // Drive one beat; called right after a rising edge
  task automatic beat(input logic [11:0] left, input logic [11:0] right, input logic sof,
                      input logic eol, input logic lane0_only, input logic marked);
    busy = 1;
    @(negedge clk);
    tvalid = 1'b1;
    tdata  = {4'h0, lane0_only ? 12'h000 : right, 4'h0, left};
    tkeep  = lane0_only ? 4'b0011 : 4'b1111;
    tuser  = sof;
    tlast  = eol;
    tdest  = dest;
    mark   = marked;
    @(posedge clk);
    busy = 0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Send the loaded frame with the malformations set; they clear afterwards
  task automatic send_frame();
    int unsigned pairs;
    int unsigned base;
    bit short_now;
    bit long_now;
    bit last_beat;
    for (int line = 0; line < int'(height); line++) begin
      current_line = line;
      short_now = (line == short_line);
      long_now = (line == long_line);
      pairs = width / 2 + (long_now ? 1 : 0) - (short_now ? short_pairs : 0);
      base = line * width;
      for (int pair = 0; pair < int'(pairs); pair++) begin
        if (line == stall_line && pair == int'(width / 4)) idle(stall_cycles);
        while (gap_percent != 0 && chance(random_state, gap_percent)) idle(1);
        last_beat = (pair == int'(pairs) - 1);
        beat(pixels[base+2*(pair%(width/2))], pixels[base+2*(pair%(width/2))+1],
             line == 0 && pair == 0 && !drop_sof, last_beat,
             short_now && last_beat && short_pairs == 0,
             (short_now && last_beat) || (long_now && pair == int'(width / 2)));
      end
      if (line == truncate_line) begin
        current_line = -1;
        frames_sent++;
        clear_malformations();
        return;
      end
      if (line != int'(height) - 1) idle(line_blank);
    end
    current_line = -1;
    frames_sent++;
    clear_malformations();
    // Take the frame blanking in cycles where one is set
    if (frame_blank_cycles != 0) idle(frame_blank_cycles);
    else idle(frame_blank_lines * (width / 2 + line_blank));
  endtask

  // Send a beat stream file, one hex word a line: a beat when bit 31 is
  // clear ([11:0] and [23:12] pixels, [24] SOF, [25] tlast, [26] lane 0
  // only, [28:27] tdest, [29] mark), else [30:0] idle cycles
  int unsigned stream_lines = 0;

  task automatic send_stream(input string file);
    int handle;
    logic [31:0] word;
    handle = $fopen(file, "r");
    if (handle == 0) $fatal(1, "sensor: cannot open %s", file);
    stream_lines = 0;
    while ($fscanf(
        handle, "%h\n", word
    ) == 1) begin
      if (word[31]) begin
        idle(word[30:0]);
        continue;
      end
      while (gap_percent != 0 && chance(random_state, gap_percent)) idle(1);
      if (word[25]) stream_lines++;
      dest = word[28:27];
      beat(word[11:0], word[23:12], word[24], word[25], word[26], word[29]);
    end
    $fclose(handle);
    dest = 2'd0;
    frames_sent++;
  endtask

endmodule
