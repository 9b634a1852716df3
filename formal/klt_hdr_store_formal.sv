// Stagger store proof harness

module klt_hdr_store_formal
  import klt_pkg::*;
#(
    parameter int unsigned EXPOSURES  = 2,
    parameter int unsigned COLUMN_W   = 5,
    parameter int unsigned MIN_HEIGHT = 16
) (
    input logic                        clk,
    input logic                        in_valid,
    input logic                        in_sof,
    input logic                        in_eol,
    input logic     [       EXP_W-1:0] in_exposure,
    input logic                        out_ready,
    input logic                        flush,
    input logic     [    HEIGHT_W-1:0] height,
    input logic     [             1:0] slot_bank,
    input logic     [STORE_ADDR_W-1:0] slot_address,
    input inj_req_t                    inj
);

  localparam int unsigned LAST = EXPOSURES - 1;
  localparam int unsigned INDEX_W = 21;
  localparam int unsigned ROW_WORDS = 1 << COLUMN_W;
  localparam int unsigned POOLS = 2 * (MAX_EXPOSURES - 1);
  localparam logic [INDEX_W-1:0] POOL_WORDS = INDEX_W'((EXPOSURES == 2) ? 2 * STORE_WORDS :
                                                                            STORE_WORDS);
  localparam logic [WIDTH_W-1:0] WIDTH = WIDTH_W'(2 * ROW_WORDS);

  logic rst = 1'b1;
  geom_cfg_t geom;
  hdr_cfg_t cfg;
  logic inj_done;

  klt_frame_if frame ();
  klt_exp_if in ();
  klt_pix_if #(.LANE_W(LIN_W)) out ();
  klt_lines_if lines ();
  klt_fault_if fault ();

  always_ff @(posedge clk) rst <= 1'b0;

  // Fixed geometry and exposure count
  assign geom = '{width: WIDTH, height: height, bayer: BAYER_RGGB};

  always_comb begin
    cfg = '0;
    cfg.exposures = 2'(EXPOSURES);
  end

  assign frame.flush = flush;
  assign in.valid = in_valid;
  assign in.sof = in_sof;
  assign in.eol = in_eol;
  assign in.exposure = in_exposure;
  assign in.data = '0;
  assign out.ready = out_ready;

  klt_hdr u_dut (
      .clk     (clk),
      .rst     (rst),
      .geom    (geom),
      .cfg     (cfg),
      .frame   (frame),
      .in      (in),
      .out     (out),
      .lines   (lines),
      .fault   (fault),
      .inj     (inj),
      .inj_done(inj_done)
  );

  // Hold the height and the watched word
  logic [HEIGHT_W-1:0] height_q;
  logic [1:0] slot_bank_q;
  logic [STORE_ADDR_W-1:0] slot_address_q;

  always_ff @(posedge clk) begin
    height_q <= height;
    slot_bank_q <= slot_bank;
    slot_address_q <= slot_address;
  end

  always_comb begin
    if (!rst) begin
      assume (height == height_q);
      assume (slot_bank == slot_bank_q);
      assume (slot_address == slot_address_q);
    end
    assume (height[0] == 1'b0);
    assume (height >= HEIGHT_W'(MIN_HEIGHT) && height <= HEIGHT_W'(2160));
  end

  // Beats as the unit takes them from its skid buffer
  logic take;
  logic beat_sof;
  logic beat_eol;
  logic [EXP_W-1:0] beat_exposure;
  logic beat_start;
  logic beat_inside;

  assign take = u_dut.take;
  assign beat_sof = u_dut.skid_sof;
  assign beat_eol = u_dut.skid_eol;
  assign beat_exposure = u_dut.skid_exposure;

  // Frame state of the stream, from the interface rules only
  logic in_frame_q;
  logic [MAX_EXPOSURES-1:0] started_q;
  logic [MAX_EXPOSURES-1:0][HEIGHT_W-1:0] lines_q;
  logic [COLUMN_W:0] column_q;
  logic [EXP_W-1:0] line_exposure_q;

  assign beat_start  = take && beat_sof && beat_exposure == '0;
  assign beat_inside = take && !beat_start && in_frame_q;

  function automatic logic [INDEX_W-1:0] row_base(logic [HEIGHT_W-1:0] row);
    return INDEX_W'(row >> 1) << COLUMN_W;
  endfunction

  // Words each pool has taken and the last exposure has passed
  logic [POOLS-1:0][INDEX_W-1:0] written;
  logic [INDEX_W-1:0] passed_odd;
  logic [INDEX_W-1:0] passed_even;
  logic [HEIGHT_W-1:0] last_begun;

  always_comb begin
    for (int pool = 0; pool < POOLS; pool++) begin
      logic [HEIGHT_W-1:0] rows;
      rows = lines_q[pool/2];
      written[pool] = row_base(rows + HEIGHT_W'(pool % 2 == 0));
      if (line_exposure_q == EXP_W'(pool / 2) && rows[0] == 1'(pool % 2)) begin
        written[pool] += INDEX_W'(column_q);
      end
    end
    passed_odd  = row_base(lines_q[LAST]);
    passed_even = row_base(lines_q[LAST] + 1'b1);
    if (line_exposure_q == EXP_W'(LAST)) begin
      if (lines_q[LAST][0]) passed_odd += INDEX_W'(column_q);
      else passed_even += INDEX_W'(column_q);
    end
    last_begun = lines_q[LAST] + HEIGHT_W'(column_q != '0 && line_exposure_q == EXP_W'(LAST));
  end

  // Place the beat
  logic [COLUMN_W:0] column_now;
  logic [HEIGHT_W-1:0] row_now;
  logic [INDEX_W-1:0] index_now;
  logic longer_now;
  logic final_now;

  assign column_now = beat_start ? '0 : column_q;
  assign row_now = beat_start ? '0 : lines_q[beat_exposure];
  assign index_now = row_base(row_now) + INDEX_W'(column_now);
  assign longer_now = beat_exposure < EXP_W'(LAST);
  assign final_now = beat_inside && beat_eol && !longer_now && row_now + 1'b1 == height;

  // Admit only beats that keep the exposure and stagger rules
  always_comb begin
    if (!rst && beat_start) begin
      assume (!beat_eol);
    end
    if (!rst && beat_inside) begin
      assume (beat_exposure <= EXP_W'(LAST));
      assume (column_q < (COLUMN_W + 1)'(ROW_WORDS));
      assume (!beat_eol || column_q == (COLUMN_W + 1)'(ROW_WORDS - 1));
      if (column_q != '0) assume (!beat_sof && beat_exposure == line_exposure_q);
      if (beat_sof) begin
        assume (!started_q[beat_exposure] && started_q[beat_exposure-1'b1]);
      end else begin
        assume (started_q[beat_exposure] && lines_q[beat_exposure] < height);
      end
      if (longer_now) begin
        assume ({1'b0, index_now} < {1'b0, POOL_WORDS} + {1'b0, passed_odd});
      end else if (column_q == '0) begin
        for (int exposure = 0; exposure < LAST; exposure++) begin
          assume (lines_q[exposure] >= (lines_q[LAST] | HEIGHT_W'(1)) + 1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      in_frame_q <= 1'b0;
      started_q  <= '0;
      lines_q    <= '0;
      column_q   <= '0;
    end else if (beat_start || beat_inside) begin
      if (beat_start) begin
        in_frame_q <= 1'b1;
        started_q  <= MAX_EXPOSURES'(1);
        lines_q    <= '0;
      end else if (beat_sof) begin
        started_q[beat_exposure] <= 1'b1;
      end
      line_exposure_q <= beat_exposure;
      column_q <= beat_eol ? '0 : column_now + 1'b1;
      if (beat_eol) begin
        lines_q[beat_exposure] <= row_now + 1'b1;
      end
      if (final_now) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  // Expected store access of the beat
  logic [STORE_BANKS-1:0] expect_write;
  logic [STORE_BANKS-1:0] expect_read;
  logic expect_access;

  always_comb begin
    expect_write = '0;
    expect_read  = '0;
    if (!rst && (beat_start || beat_inside)) begin
      if (longer_now) begin
        if (EXPOSURES == 3) expect_write[{beat_exposure[0], row_now[0]}] = 1'b1;
        else expect_write[{index_now[STORE_ADDR_W], row_now[0]}] = 1'b1;
      end else if (EXPOSURES == 3) begin
        expect_read = '1;
      end else begin
        expect_read = index_now[STORE_ADDR_W] ? 4'b1100 : 4'b0011;
      end
    end
    expect_access = (expect_write | expect_read) != '0;
  end

  // Watched word: its pool, its offset in the pool and its shadow
  logic slot_exposure;
  logic slot_parity;
  logic [INDEX_W-1:0] slot_offset;
  logic [INDEX_W-1:0] slot_written;
  logic slot_write;
  logic slot_read;
  logic held_q;
  logic held_exposure_q;
  logic held_parity_q;
  logic [INDEX_W-1:0] held_index_q;
  logic read_even_q;
  logic read_odd_q;
  logic ended_q;

  assign slot_exposure = (EXPOSURES == 3) ? slot_bank[1] : 1'b0;
  assign slot_parity = slot_bank[0];
  assign slot_offset = (EXPOSURES == 3) ? INDEX_W'(slot_address) :
      INDEX_W'({slot_bank[1], slot_address});
  assign slot_written = written[{slot_exposure, slot_parity}];
  assign slot_write = u_dut.u_store.bank_write[slot_bank] && u_dut.u_store.addr == slot_address;
  assign slot_read = u_dut.u_store.bank_read[slot_bank] && u_dut.u_store.addr == slot_address;

  always_ff @(posedge clk) begin
    if (rst || flush || beat_start) begin
      held_q <= 1'b0;
    end
    if (!rst && slot_write) begin
      held_q <= 1'b1;
      held_exposure_q <= beat_exposure[0];
      held_parity_q <= row_now[0];
      held_index_q <= index_now;
      read_even_q <= 1'b0;
      read_odd_q <= 1'b0;
    end else if (!rst && slot_read) begin
      if (row_now[0]) read_odd_q <= 1'b1;
      else read_even_q <= 1'b1;
    end
    ended_q <= !rst && final_now;
  end

  // Store access follows the pool map
  always_comb begin
    if (!rst) begin
      assert (u_dut.u_store.bank_write == expect_write);
      assert (u_dut.u_store.bank_read == expect_read);
      if (expect_access) assert (u_dut.u_store.addr == index_now[STORE_ADDR_W-1:0]);
    end
  end

  // A read finds the word the beat needs, written in this frame
  always_comb begin
    if (!rst && slot_read) begin
      assert (held_q);
      assert (held_index_q == index_now);
      assert (held_exposure_q == slot_exposure && held_parity_q == slot_parity);
    end
  end

  // A word is overwritten only after both rows of its quad have read it
  always_comb begin
    if (!rst && slot_write && held_q && !beat_start) begin
      assert (read_even_q && read_odd_q);
    end
  end

  // Every word of a frame is read by its end
  always_comb begin
    if (!rst && ended_q && held_q) begin
      assert (read_even_q && read_odd_q);
    end
  end

  // Reach reads of both rows and the end of a frame
  always_comb begin
    if (!rst) begin
      cover (slot_read && !row_now[0]);
      cover (slot_read && row_now[0]);
      cover (ended_q && held_q);
    end
  end

  // Stream state against the unit's counters
  always_comb begin
    if (!rst) begin
      assert (u_dut.in_frame == in_frame_q);
      assert (u_dut.column == PAIR_W'(column_q));
      assert (column_q <= (COLUMN_W + 1)'(ROW_WORDS));
      if (!in_frame_q) assert (column_q == '0);
    end
    if (!rst && in_frame_q) begin
      assert (started_q[0]);
      assert (lines_q[LAST] < height);
      for (int exposure = 0; exposure < MAX_EXPOSURES; exposure++) begin
        if (exposure > LAST || !started_q[exposure]) begin
          assert (lines_q[exposure] == '0);
        end else begin
          assert (lines_q[exposure] <= height);
          assert (u_dut.rows[exposure] == lines_q[exposure]);
          assert (u_dut.bases[exposure] == row_base(lines_q[exposure]));
        end
        if (exposure > 0 && started_q[exposure]) assert (started_q[exposure-1]);
        if (exposure > LAST) assert (!started_q[exposure]);
      end
      if (column_q != '0) begin
        assert (line_exposure_q <= EXP_W'(LAST));
        assert (started_q[line_exposure_q]);
        assert (lines_q[line_exposure_q] < height);
      end
      for (int pool = 0; pool < POOLS; pool++) begin
        if (pool / 2 < LAST) begin
          assert (u_dut.u_store.marks[pool] == written[pool]);
          assert ({1'b0, written[pool]} <= {1'b0, POOL_WORDS} + {1'b0, passed_odd});
        end else begin
          assert (u_dut.u_store.marks[pool] == '0);
        end
      end
      if (last_begun != '0) begin
        for (int exposure = 0; exposure < LAST; exposure++) begin
          assert (lines_q[exposure] >= ((last_begun - 1'b1) | HEIGHT_W'(1)) + 1'b1);
        end
      end
    end
  end

  // Shadow of the watched word against the stream state
  always_comb begin
    if (!rst && in_frame_q) begin
      assert (held_q == (slot_written > slot_offset));
      if (held_q) begin
        assert (held_exposure_q == slot_exposure && held_parity_q == slot_parity);
        assert ((held_index_q & (POOL_WORDS - 1'b1)) == slot_offset);
        assert (held_index_q < slot_written);
        assert ({1'b0, held_index_q} + {1'b0, POOL_WORDS} >= {1'b0, slot_written});
        assert (read_even_q == (passed_even > held_index_q));
        assert (read_odd_q == (passed_odd > held_index_q));
      end
    end
  end

endmodule
