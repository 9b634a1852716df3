// DMA statistics block reader

module klt_dma_stats
  import klt_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH  = 32,
    parameter int unsigned BLOCK_WORDS = STATS_WORDS
) (
    input  logic                                       clk,
    input  logic                                       rst,
           klt_stats_if.dma                            stats,
    input  logic                                       start,
    input  logic                                       skip,
    input  logic                                       stop,
    input  logic            [          AXI_ADDR_W-1:0] base,
    output logic                                       finished,
    output logic                                       written,
    output logic                                       read_error,
    output logic            [                     1:0] read_fixed,
    output logic            [                    31:0] crc,
    output logic                                       busy,
    output logic                                       request,
    output logic            [     DMA_WORD_ADDR_W-1:0] burst_addr,
    output logic            [                     3:0] burst_len,
    input  logic                                       grant,
    output logic                                       data_push,
    input  logic                                       data_pop,
    output logic            [          AXI_DATA_W-1:0] data_rdata,
    output logic                                       data_empty,
    output logic            [$clog2(FIFO_DEPTH+1)-1:0] data_count,
    output logic                                       data_clear,
    output logic            [                     1:0] corrected,
    output logic                                       uncorrectable,
    input  inj_req_t                                   inj,
    output logic                                       inj_done
);

  localparam int unsigned HALF_W = AXI_DATA_W / 2;
  localparam int unsigned HALF_CODE_W = HALF_W + RAM_CHECK_W;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned WORD_W = $clog2(BLOCK_WORDS + 1);
  localparam int unsigned BEAT_BITS = $clog2(DMA_MAX_BEATS);
  localparam int unsigned LEN_W = BEAT_BITS + 1;
  localparam int unsigned PAGE_WORDS = 256;

  // Bursts are cut at every DMA_MAX_BEATS-word boundary, which keeps them
  // inside a 4 KB page only while that size divides the page
  if (DMA_MAX_BEATS != (1 << BEAT_BITS) || DMA_MAX_BEATS > PAGE_WORDS
      || BLOCK_WORDS > (1 << (STATS_ADDR_W - 1))) begin : g_size_error
    $error("klt_dma_stats: DMA_MAX_BEATS must be a power of two up to 256 and the block must fit");
  end

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_READ,
    PHASE_SEND
  } phase_e;

  phase_e                       phase;
  logic   [         WORD_W-1:0] read_count;
  logic   [         WORD_W-1:0] pushed_count;
  logic   [         WORD_W-1:0] granted_count;
  logic   [         WORD_W-1:0] popped_count;
  logic   [        COUNT_W-1:0] queued;
  logic   [DMA_WORD_ADDR_W-1:0] next_addr;
  logic                         error_seen;
  logic                         halt;
  logic                         read_pending;
  logic                         read_landing;
  logic                         arrive;
  logic                         take_bank;
  logic                         skip_bank;
  logic                         reads_done;
  logic                         settled;
  logic   [                1:0] owed;
  logic   [                1:0] release_wait;
  logic                         bank_seen;

  assign halt = error_seen || stop;

  // Release banks of frames that were not read first, because banks come in
  // frame order. bank_valid may trail a release by a cycle, so it is ignored
  // from each release for three cycles.
  assign bank_seen = stats.bank_valid && !stats.release_bank && (release_wait == '0)
      && (phase == PHASE_IDLE);
  assign skip_bank = bank_seen && (owed != '0);
  assign take_bank = bank_seen && (owed == '0) && start;

  always_ff @(posedge clk) begin
    if (rst) begin
      owed         <= '0;
      release_wait <= '0;
    end else begin
      if (skip && !skip_bank && (owed != '1)) begin
        owed <= owed + 1'b1;
      end else if (skip_bank && !skip) begin
        owed <= owed - 1'b1;
      end
      release_wait <= {release_wait[0], stats.release_bank};
    end
  end

  // Issue reads while the FIFO has room for every word in flight
  logic [COUNT_W+1:0] committed;
  logic               read_next;

  assign committed = (COUNT_W + 2)'(data_count) + (COUNT_W + 2)'(stats.rd_en)
      + (COUNT_W + 2)'(read_pending) + (COUNT_W + 2)'(read_landing);
  assign read_next = (phase == PHASE_READ) && !halt && (read_count != WORD_W'(BLOCK_WORDS))
      && (committed < (COUNT_W + 2)'(FIFO_DEPTH));
  assign reads_done = !stats.rd_en && !read_pending && !read_landing
      && (halt || (read_count == WORD_W'(BLOCK_WORDS)));

  always_ff @(posedge clk) begin
    if (rst) begin
      stats.rd_en  <= 1'b0;
      read_pending <= 1'b0;
      read_landing <= 1'b0;
    end else begin
      stats.rd_en  <= read_next;
      read_pending <= stats.rd_en;
      read_landing <= read_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (read_next) begin
      stats.rd_addr <= STATS_ADDR_W'(read_count);
    end
  end

  assign arrive = read_landing;
  assign data_push = arrive && !halt && !stats.rd_error;
  assign read_error = arrive && !halt && stats.rd_error;

  // Pass on the corrections of every word that arrives, also after a stop,
  // because the statistics unit counts each of them in CORR_COUNT
  assign read_fixed = arrive ? stats.rd_corrected : '0;

  // Release the bank once no read is in flight
  always_ff @(posedge clk) begin
    if (rst) begin
      stats.release_bank <= 1'b0;
    end else begin
      stats.release_bank <= skip_bank || ((phase == PHASE_READ) && reads_done);
    end
  end

  // Cut bursts at boundaries of DMA_MAX_BEATS words
  logic [ LEN_W-1:0] to_boundary;
  logic [WORD_W-1:0] remaining;
  logic [ LEN_W-1:0] len_words;

  assign to_boundary = LEN_W'(DMA_MAX_BEATS) - LEN_W'(next_addr[BEAT_BITS-1:0]);
  assign remaining = WORD_W'(BLOCK_WORDS) - granted_count;
  assign len_words = (remaining < WORD_W'(to_boundary)) ? LEN_W'(remaining) : to_boundary;

  assign request = (phase != PHASE_IDLE) && !halt && (granted_count != WORD_W'(BLOCK_WORDS))
      && (queued >= COUNT_W'(len_words));
  assign burst_addr = next_addr;
  assign burst_len = 4'(len_words - 1'b1);

  // End once every granted word has left
  assign settled = (phase == PHASE_SEND) && (popped_count == granted_count)
      && (halt || (granted_count == WORD_W'(BLOCK_WORDS)));
  assign finished = settled;
  assign written = settled && (granted_count == WORD_W'(BLOCK_WORDS));
  assign data_clear = settled;
  assign busy = (phase != PHASE_IDLE);

  always_ff @(posedge clk) begin
    if (rst) begin
      phase <= PHASE_IDLE;
    end else begin
      case (phase)
        PHASE_IDLE: if (take_bank) phase <= PHASE_READ;
        PHASE_READ: if (reads_done) phase <= PHASE_SEND;
        PHASE_SEND: if (settled) phase <= PHASE_IDLE;
        default:    phase <= PHASE_IDLE;
      endcase
    end
  end

  // Count words through the block
  always_ff @(posedge clk) begin
    if (rst) begin
      read_count    <= '0;
      pushed_count  <= '0;
      granted_count <= '0;
      popped_count  <= '0;
      queued        <= '0;
      error_seen    <= 1'b0;
    end else if (take_bank) begin
      read_count    <= '0;
      pushed_count  <= '0;
      granted_count <= '0;
      popped_count  <= '0;
      queued        <= '0;
      error_seen    <= 1'b0;
    end else begin
      if (read_next) begin
        read_count <= read_count + 1'b1;
      end
      if (data_push) begin
        pushed_count <= pushed_count + 1'b1;
      end
      if (grant) begin
        granted_count <= granted_count + WORD_W'(len_words);
      end
      if (data_pop) begin
        popped_count <= popped_count + 1'b1;
      end
      queued <= queued + COUNT_W'(data_push) - (grant ? COUNT_W'(len_words) : '0);
      if (read_error) begin
        error_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_bank) begin
      next_addr <= base[AXI_ADDR_W-1:4];
    end else if (grant) begin
      next_addr <= next_addr + DMA_WORD_ADDR_W'(len_words);
    end
  end

  // Flip injected bits into the low half
  logic [HALF_CODE_W-1:0] inject;

  klt_inj_mask #(
      .CODE_W(HALF_CODE_W),
      .TARGET(INJ_DMA_STATS)
  ) u_inj (
      .clk  (clk),
      .rst  (rst),
      .inj  (inj),
      .write(data_push),
      .mask (inject),
      .done (inj_done)
  );

  // Word FIFO in two checked halves
  logic [1:0] half_empty;
  logic [1:0] half_full;
  logic [1:0] half_broken;
  logic [1:0][COUNT_W-1:0] half_count;

  for (genvar half = 0; half < 2; half++) begin : g_half
    klt_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH(HALF_W),
        .ECC  (1'b1)
    ) u_data (
        .clk          (clk),
        .rst          (rst),
        .clear        (data_clear),
        .push         (data_push),
        .wdata        (stats.rd_data[HALF_W*half+:HALF_W]),
        .inject       ((half == 0) ? inject : '0),
        .full         (half_full[half]),
        .pop          (data_pop),
        .rdata        (data_rdata[HALF_W*half+:HALF_W]),
        .empty        (half_empty[half]),
        .count        (half_count[half]),
        .corrected    (corrected[half]),
        .uncorrectable(half_broken[half])
    );
  end

  assign data_empty = |half_empty;
  assign data_count = half_count[0];
  assign uncorrectable = |half_broken;

  // CRC of the block in address order
  klt_crc32 u_crc (
      .clk  (clk),
      .rst  (rst),
      .valid(data_push),
      .start(pushed_count == '0),
      .data (stats.rd_data),
      .bytes(5'(AXI_DATA_W / 8)),
      .crc  (crc)
  );

  logic unused_bits;
  assign unused_bits = ^{base[3:0], half_full, half_count[1], stats.bank};

endmodule
