// Tone line buffer proof harness

module klt_tone_lines_formal
  import klt_pkg::*;
#(
    parameter bit          FULL_RATE = 1'b0,
    parameter int unsigned COLUMN_W  = 5
) (
    input logic           clk,
    input logic           in_valid,
    input logic           in_sof,
    input logic           in_eol,
    input logic           out_ready,
    input logic           flush,
    input logic     [4:0] height,
    input logic     [4:0] slot_address,
    input inj_req_t       inj
);

  localparam int unsigned ROW_W = 5;
  localparam int unsigned ROW_STAGE = 34;
  localparam logic [COLUMN_W-1:0] LAST_COLUMN = '1;

  logic rst = 1'b1;
  geom_cfg_t geom;
  tone_cfg_t cfg;
  logic inj_done;

  klt_frame_if frame ();
  klt_tone_if seq ();
  klt_pix_if #(.LANE_W(LIN_W)) in ();
  klt_pix_if #(.LANE_W(PIX_W)) out ();
  klt_fault_if fault ();

  always_ff @(posedge clk) rst <= 1'b0;

  // Lines of 2^COLUMN_W pairs, a held height of 2 to 30 rows
  assign geom = '{width: WIDTH_W'(2 << COLUMN_W), height: HEIGHT_W'(height), bayer: BAYER_RGGB};
  assign cfg = '0;

  assign frame.flush = flush;
  assign in.valid = in_valid;
  assign in.sof = in_sof;
  assign in.eol = in_eol;
  assign in.data = '0;
  assign out.ready = out_ready;
  assign seq.grant = 1'b0;
  assign seq.frame_count = '0;
  assign seq.start = 1'b0;
  assign seq.in_flight = 1'b0;
  assign seq.test_start = 1'b0;
  assign seq.test_end = 1'b0;

  klt_tone u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .seq     (seq),
      .in      (in),
      .out     (out),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

  // Hold the height and the watched address
  logic [4:0] height_q;
  logic [4:0] slot_address_q;

  always_ff @(posedge clk) begin
    height_q <= height;
    slot_address_q <= slot_address;
  end

  always_comb begin
    if (!rst) begin
      assume (height == height_q);
      assume (slot_address == slot_address_q);
    end
    assume (height[0] == 1'b0 && height >= 5'd2);
    assume ((slot_address >> COLUMN_W) == '0);
    if (FULL_RATE && !rst) assume (in_valid && out_ready);
  end

  // Beat positions: frame parity, row (the height for the replayed row) and
  // column
  typedef struct packed {
    logic                tag;
    logic [ROW_W-1:0]    row;
    logic [COLUMN_W-1:0] column;
  } place_t;

  function automatic place_t next_place(place_t place, logic [ROW_W-1:0] rows);
    place_t next;
    next = place;
    next.column = place.column + 1'b1;
    if (place.column == LAST_COLUMN) begin
      next.row = place.row + 1'b1;
      if (place.row == rows) begin
        next.tag = !place.tag;
        next.row = '0;
      end
    end
    return next;
  endfunction

  // Beats into the pipeline, counted from the skid buffer output
  typedef enum logic [1:0] {
    FEED_IDLE,
    FEED_LIVE,
    FEED_DRAIN
  } feed_e;

  feed_e  feed;
  place_t at_input;
  logic   en;
  logic   beat_in;
  logic   drain_in;
  logic   enter;

  assign en = u_dut.en;
  assign beat_in = en && u_dut.skid_valid && (feed == FEED_LIVE || (feed == FEED_IDLE && u_dut.skid_sof));
  assign drain_in = en && feed == FEED_DRAIN;
  assign enter = beat_in || drain_in;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      feed     <= FEED_IDLE;
      at_input <= '0;
    end else if (enter) begin
      at_input <= next_place(at_input, height);
      if (feed == FEED_IDLE) feed <= FEED_LIVE;
      if (at_input.column == LAST_COLUMN) begin
        if (feed == FEED_DRAIN) feed <= FEED_IDLE;
        else if (at_input.row + 1'b1 == height) feed <= FEED_DRAIN;
      end
    end
  end

  // Carry each beat's place beside the pipeline
  logic   [ROW_STAGE:1] carried;
  place_t [ROW_STAGE:1] place;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      carried <= '0;
    end else if (en) begin
      carried <= {carried[ROW_STAGE-1:1], enter};
    end
    if (en) begin
      place <= {place[ROW_STAGE-1:1], at_input};
    end
  end

  // Beats out of the row stage
  logic   fresh;
  place_t passed;
  place_t at_row_stage;
  logic   beat_out;

  assign beat_out = en && carried[ROW_STAGE];
  assign at_row_stage = place[ROW_STAGE];

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      fresh <= 1'b1;
    end else if (beat_out) begin
      fresh  <= 1'b0;
      passed <= at_row_stage;
    end
  end

  // The pipeline holds consecutive beats, the oldest next after the last one
  // out of the row stage
  place_t [ROW_STAGE:0] follow;

  always_comb begin
    follow[ROW_STAGE] = fresh ? place_t'(0) : next_place(passed, height);
    for (int stage = ROW_STAGE; stage >= 1; stage--) begin
      follow[stage-1] = carried[stage] ? next_place(place[stage], height) : follow[stage];
    end
  end

  always_comb begin
    if (!rst) begin
      assert (at_input == follow[0]);
      for (int stage = 1; stage <= ROW_STAGE; stage++) begin
        assert (u_dut.valid[stage] == carried[stage]);
        if (carried[stage]) begin
          assert (place[stage] == follow[stage]);
          assert (place[stage].row <= height);
          assert (u_dut.beat[stage].column == PAIR_W'(place[stage].column));
          assert (u_dut.beat[stage].odd == place[stage].row[0]);
          assert (u_dut.beat[stage].fetch == (!place[stage].row[0] && place[stage].row != '0));
          assert (u_dut.beat[stage].first == (place[stage].row == '0 && place[stage].column == '0));
        end
      end
      if (fresh) begin
        assert (follow[ROW_STAGE].row == '0 && follow[ROW_STAGE].column == '0);
      end else begin
        assert (passed.row <= height);
      end
    end
  end

  // Feed state against the unit's own counters
  always_comb begin
    if (!rst) begin
      assert (at_input.row <= height);
      assert (u_dut.state == 2'(feed));
      assert (u_dut.column == PAIR_W'(at_input.column));
      case (feed)
        FEED_IDLE: assert (at_input.row == '0 && at_input.column == '0 && u_dut.row == '0);
        FEED_LIVE: begin
          assert (at_input.row < height && u_dut.row == HEIGHT_W'(at_input.row));
          assert (at_input.row != '0 || at_input.column != '0);
        end
        default:   assert (at_input.row == height && u_dut.row == HEIGHT_W'(height));
      endcase
      if (feed == FEED_LIVE) assert (u_dut.row_flag[0]);
      if (!fresh && passed.row != '0) assert (u_dut.row_flag[1]);
    end
  end

  // Each RAM is accessed by the beat at its stage, in its column
  always_comb begin
    if (!rst) begin
      assert (u_dut.ram_access[0] == beat_in);
      if (u_dut.ram_access[0]) begin
        assert (u_dut.ram_write[0] == !at_input.row[0]);
        assert (u_dut.ram_addr[0] == PAIR_W'(at_input.column));
      end
      assert (u_dut.ram_access[1] == (beat_out && (at_row_stage.row[0] || at_row_stage.row >= 5'd2)));
      if (u_dut.ram_access[1]) begin
        assert (u_dut.ram_write[1] == at_row_stage.row[0]);
        assert (u_dut.ram_addr[1] == PAIR_W'(at_row_stage.column));
      end
    end
  end

  // Watched word of each RAM: written, not yet read
  logic [1:0] slot_write;
  logic [1:0] slot_read;
  logic [1:0] held_q;
  logic [1:0][ROW_W-1:0] held_row_q;
  logic [1:0] held_tag_q;
  place_t [1:0] access;

  assign access = {at_row_stage, at_input};

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      slot_write[index] = u_dut.ram_access[index] && u_dut.ram_write[index] &&
          u_dut.ram_addr[index] == PAIR_W'(slot_address);
      slot_read[index] = u_dut.ram_access[index] && !u_dut.ram_write[index] &&
          u_dut.ram_addr[index] == PAIR_W'(slot_address);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (rst || flush) begin
        held_q[index] <= 1'b0;
      end else if (slot_write[index]) begin
        held_q[index] <= 1'b1;
        held_row_q[index] <= access[index].row;
        held_tag_q[index] <= access[index].tag;
      end else if (slot_read[index]) begin
        held_q[index] <= 1'b0;
      end
    end
  end

  // A read finds the word of the row above, written in this frame, and no
  // word is written again before it is read
  always_comb begin
    if (!rst) begin
      for (int index = 0; index < 2; index++) begin
        if (slot_read[index]) begin
          assert (held_q[index]);
          assert (held_row_q[index] + 1'b1 == access[index].row);
          assert (held_tag_q[index] == access[index].tag);
        end
        if (slot_write[index]) assert (!held_q[index]);
      end
    end
  end

  // Shadow of the watched words against the stream position: RAM 0 before
  // the next input beat, RAM 1 after the last beat out of the row stage
  always_comb begin
    logic done_input;
    logic done_stage;
    done_input = slot_address < at_input.column;
    done_stage = slot_address <= passed.column;
    if (!rst) begin
      if (feed != FEED_LIVE) begin
        assert (!held_q[0]);
      end else if (at_input.row[0]) begin
        assert (held_q[0] == !done_input);
        if (held_q[0])
          assert (held_row_q[0] + 1'b1 == at_input.row && held_tag_q[0] == at_input.tag);
      end else begin
        assert (held_q[0] == done_input);
        if (held_q[0]) assert (held_row_q[0] == at_input.row && held_tag_q[0] == at_input.tag);
      end
      if (fresh) begin
        assert (!held_q[1]);
      end else if (passed.row[0]) begin
        assert (held_q[1] == done_stage);
        if (held_q[1]) assert (held_row_q[1] == passed.row && held_tag_q[1] == passed.tag);
      end else begin
        assert (held_q[1] == (passed.row != '0 && !done_stage));
        if (held_q[1]) assert (held_row_q[1] + 1'b1 == passed.row && held_tag_q[1] == passed.tag);
      end
    end
  end

  // Reach reads of both RAMs, the replayed row and a replay read after the
  // next frame has begun
  always_comb begin
    if (!rst) begin
      cover (slot_read[0]);
      cover (slot_read[1] && at_row_stage.row == height);
      cover (slot_read[1] && at_row_stage.tag != at_input.tag);
    end
  end

endmodule
