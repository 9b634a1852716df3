// Line-buffer controller

module klt_linebuf #(
    parameter int unsigned K     = 4,
    parameter int unsigned WIDTH = 40,
    parameter int unsigned DEPTH = 1920
) (
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        clear,
    input  logic                        en,
    input  logic                        in_valid,
    input  logic                        in_first,
    input  logic                        in_last,
    input  logic                        in_gen,
    input  logic [WIDTH-1:0]            in_data,
    input  logic [WIDTH+7:0]            inject,
    output logic                        out_valid,
    output logic                        out_first,
    output logic                        out_last,
    output logic [      K:0][WIDTH-1:0] out_data,
    output logic                        corrected,
    output logic                        uncorrectable
);

  localparam int unsigned CHECK_W = klt_pkg::RAM_CHECK_W;
  localparam int unsigned CODE_W = WIDTH + CHECK_W;
  localparam int unsigned SLOTS = K + 1;
  localparam int unsigned BELOW = (K + 1) / 2;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SEL_W = $clog2(SLOTS + 1);
  localparam int unsigned LIVE_W = $clog2(K + 2);
  localparam int unsigned GEN_W = $clog2(BELOW + 1);
  localparam logic [SEL_W-1:0] BYPASS = SEL_W'(SLOTS);

  typedef logic [K:0][SEL_W-1:0] select_t;

  // Row state
  logic [LIVE_W-1:0] live_count;
  logic [GEN_W-1:0] gen_count;
  logic [SLOT_W-1:0] next_slot;
  logic [SLOTS-1:0] flags;
  logic [ADDR_W-1:0] column;
  select_t row_select;
  logic [SLOTS-1:0] row_read;
  logic [SLOTS-1:0] row_write;
  logic row_output;

  // Row state for a word that starts a row
  logic [LIVE_W-1:0] live_base;
  logic [GEN_W-1:0] gen_base;
  logic [SLOT_W-1:0] slot_base;
  logic [SLOTS-1:0] flags_base;
  logic [LIVE_W-1:0] live_start;
  logic [GEN_W-1:0] gen_start;
  logic [SLOT_W-1:0] next_slot_start;
  logic [SLOTS-1:0] flags_start;
  select_t select_start;
  logic [SLOTS-1:0] read_start;
  logic [SLOTS-1:0] write_start;
  logic output_start;

  // Current word
  logic accept;
  logic [ADDR_W-1:0] word_addr;
  select_t word_select;
  logic [SLOTS-1:0] word_selected;
  logic [SLOTS-1:0] word_flags;
  logic [SLOTS-1:0] word_read;
  logic [SLOTS-1:0] word_write;
  logic word_output;
  logic [CODE_W-1:0] write_code;

  // Read stage
  logic s1_valid;
  logic s1_first;
  logic s1_last;
  logic [WIDTH-1:0] s1_data;
  select_t s1_select;
  logic [SLOTS-1:0] s1_read;
  logic [SLOTS-1:0][CODE_W-1:0] ram_rdata;
  logic [SLOTS-1:0][WIDTH-1:0] ram_data;
  logic [SLOTS-1:0] ram_corrected;
  logic [SLOTS-1:0] ram_uncorrectable;
  logic [K:0][WIDTH-1:0] window;

  assign accept = en && in_valid;

  // Start from a cleared frame when clear meets the first word
  assign live_base = clear ? '0 : live_count;
  assign gen_base = clear ? '0 : gen_count;
  assign slot_base = clear ? '0 : next_slot;
  assign flags_base = clear ? '0 : flags;

  // Choose the window source of every row for a new row. A distance of d
  // rows back from the slot of the row being written is slot (base - d),
  // and distance 0 of a live row is the incoming word itself.
  always_comb begin
    int unsigned row;
    int unsigned gen_row;
    int unsigned distance;
    logic [SLOT_W-1:0] slot;

    row = (int'(live_base) > K) ? K : int'(live_base);
    gen_row = int'(gen_base) + 1;
    live_start = live_base;
    gen_start = gen_base;
    next_slot_start = slot_base;
    flags_start = flags_base;
    write_start = '0;
    output_start = 1'b1;

    if (in_gen) begin
      gen_start = GEN_W'(gen_row);
    end else begin
      if (int'(live_base) <= K) live_start = live_base + 1'b1;
      next_slot_start = (int'(slot_base) == K) ? '0 : slot_base + 1'b1;
      flags_start[slot_base] = 1'b1;
      write_start[slot_base] = 1'b1;
      output_start = (row >= BELOW);
    end

    read_start = '0;
    for (int unsigned index = 0; index <= K; index++) begin
      if (in_gen) begin
        distance = (index + gen_row >= K + 1) ? 1 + gen_row + index - K : 1 + K - gen_row - index;
      end else if (row + index < K) begin
        distance = 2 * row + index - K;
      end else begin
        distance = K - index;
      end

      slot = SLOT_W'((int'(slot_base) >= distance) ? int'(slot_base) - distance
                                                   : int'(slot_base) + SLOTS - distance);
      if (!in_gen && distance == 0) begin
        select_start[index] = BYPASS;
      end else begin
        select_start[index] = SEL_W'(slot);
        read_start[slot] = output_start;
      end
    end
  end

  // Hold row state
  always_ff @(posedge clk) begin
    if (rst) begin
      live_count <= '0;
      gen_count  <= '0;
      next_slot  <= '0;
      flags      <= '0;
      column     <= '0;
      row_select <= '0;
      row_read   <= '0;
      row_write  <= '0;
      row_output <= 1'b0;
    end else begin
      if (clear) begin
        live_count <= '0;
        gen_count  <= '0;
        next_slot  <= '0;
        flags      <= '0;
      end
      if (accept) begin
        column <= word_addr + 1'b1;
      end
      if (accept && in_first) begin
        live_count <= live_start;
        gen_count  <= gen_start;
        next_slot  <= next_slot_start;
        flags      <= flags_start;
        row_select <= select_start;
        row_read   <= read_start;
        row_write  <= write_start;
        row_output <= output_start;
      end
    end
  end

  // Address and enable the RAMs
  assign word_addr = in_first ? '0 : column;
  assign word_select = in_first ? select_start : row_select;
  assign word_selected = in_first ? read_start : row_read;
  assign word_write = in_first ? write_start : row_write;
  assign word_output = in_first ? output_start : row_output;
  assign word_flags = in_first ? flags_start : flags;
  assign word_read = word_selected & word_flags;

  klt_secded_enc #(
      .DATA_W (WIDTH),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data(in_data),
      .code(write_code)
  );

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    klt_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk  (clk),
        .en   (accept && (word_write[slot] || word_read[slot])),
        .we   (word_write[slot]),
        .addr (word_addr),
        .wdata(write_code ^ inject),
        .rdata(ram_rdata[slot])
    );

    klt_secded_dec #(
        .DATA_W (WIDTH),
        .CHECK_W(CHECK_W)
    ) u_dec (
        .code         (ram_rdata[slot]),
        .data         (ram_data[slot]),
        .corrected    (ram_corrected[slot]),
        .uncorrectable(ram_uncorrectable[slot])
    );
  end

  // Register the read stage
  always_ff @(posedge clk) begin
    if (rst) begin
      s1_valid  <= 1'b0;
      s1_read   <= '0;
      s1_select <= '0;
    end else if (en) begin
      s1_valid  <= accept && word_output;
      s1_read   <= accept ? word_read : '0;
      s1_select <= word_select;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      s1_first <= in_first;
      s1_last  <= in_last;
      s1_data  <= in_data;
    end
  end

  // Assemble the window
  always_comb begin
    for (int unsigned index = 0; index <= K; index++) begin
      window[index] = s1_data;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (s1_select[index] == SEL_W'(slot)) window[index] = ram_data[slot];
      end
    end
  end

  // Register the output stage
  always_ff @(posedge clk) begin
    if (rst) begin
      out_valid     <= 1'b0;
      corrected     <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      corrected     <= en && |(s1_read & ram_corrected);
      uncorrectable <= en && |(s1_read & ram_uncorrectable);
      if (en) begin
        out_valid <= s1_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_first <= s1_first;
      out_last  <= s1_last;
      out_data  <= window;
    end
  end

endmodule
