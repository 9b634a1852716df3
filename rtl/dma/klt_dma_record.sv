// DMA metadata records

module klt_dma_record
  import klt_pkg::*;
  import klt_dma_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst,
           klt_desc_if.dma                        desc,
    input  logic           [ DMA_SLOTS-1:0]       status_take,
    input  slot_cfg_t      [ DMA_SLOTS-1:0]       slot_cfg,
    input  logic           [ DMA_SLOTS-1:0]       aborted,
    input  logic           [ DMA_SLOTS-1:0]       bus_failed,
    input  logic           [ DMA_SLOTS-1:0]       timed_out,
    input  logic           [ DMA_SLOTS-1:0]       stats_written,
    input  logic           [ DMA_SLOTS-1:0]       stats_failed,
    input  logic                                  input_ptr,
    input  logic                                  y_end,
    input  logic                                  uv_end,
    input  logic           [          31:0]       y_crc,
    input  logic           [          31:0]       uv_crc,
    input  logic           [          31:0]       stats_crc,
    input  logic           [ DMA_SLOTS-1:0]       used,
    input  logic           [ DMA_SLOTS-1:0]       slot_open,
    input  logic           [ DMA_SLOTS-1:0][ 3:0] slot_fixed,
    input  logic           [ DMA_SLOTS-1:0]       slot_broken,
    input  logic                                  late_fixed,
    input  logic                                  record_ptr,
    input  logic                                  record_grant,
    input  logic                                  record_done,
    input  logic                                  response,
    input  logic                                  response_error,
    input  logic                                  response_slot,
    input  logic                                  beat_slot,
    input  logic                                  beat_phase,
    output logic           [AXI_DATA_W-1:0]       record_beat,
    output logic           [ DMA_SLOTS-1:0][31:0] kept_crc_y,
    output logic           [ DMA_SLOTS-1:0][31:0] kept_crc_uv,
    output logic                                  test_fault
);

  logic [DMA_SLOTS-1:0][       31:0] crc_y;
  logic [DMA_SLOTS-1:0][       31:0] crc_uv;
  logic [DMA_SLOTS-1:0][       31:0] status_word;
  logic [DMA_SLOTS-1:0][       31:0] corrected_count;
  logic [DMA_SLOTS-1:0][FAULT_W-1:0] fault_flags;
  logic [DMA_SLOTS-1:0]              ref_used;
  logic [DMA_SLOTS-1:0]              ref_failed;

  // Status word, with the test frame compare
  logic [         31:0]              record_status;
  logic [  FAULT_W-1:0]              record_faults;
  logic                              record_aborted;
  logic                              record_stats;
  logic                              crc_differs;

  // Corrections and double-bit errors of the frame's own words in the DMA
  logic [DMA_SLOTS-1:0][       31:0] placed_fixed;
  logic [DMA_SLOTS-1:0]              placed_broken;
  logic [          2:0]              carry_fixed;
  logic                              late_parked;

  always_comb begin
    record_faults = fault_flags[record_ptr];
    record_faults[FLT_ECC_DATA] = record_faults[FLT_ECC_DATA] || placed_broken[record_ptr];
  end
  assign record_aborted = aborted[record_ptr] || status_word[record_ptr][0];
  assign record_stats   = stats_written[record_ptr] && !stats_failed[record_ptr];

  always_comb begin
    crc_differs = (crc_y[record_ptr] != slot_cfg[record_ptr].expect_crc_y)
        || (crc_uv[record_ptr] != slot_cfg[record_ptr].expect_crc_uv);
    if (slot_cfg[record_ptr].stats_enable) begin
      crc_differs = crc_differs
          || ((record_stats ? stats_crc : 32'b0) != slot_cfg[record_ptr].expect_crc_stats);
    end
  end

  always_comb begin
    record_status = '0;
    record_status[REC_GRID] = status_word[record_ptr][REC_GRID];
    record_status[REC_GRID_FRAME_LSB+:TONE_GRID_FRAME_W] =
        status_word[record_ptr][REC_GRID_FRAME_LSB+:TONE_GRID_FRAME_W];
    record_status[REC_ABORTED] = record_aborted;
    record_status[REC_BUS_ERROR] = bus_failed[record_ptr] || status_word[record_ptr][REC_BUS_ERROR];
    record_status[REC_MALFORMED] = record_faults[FLT_MALFORMED];
    record_status[REC_RECOVERY] = record_faults[FLT_EB_OVERFLOW] || record_faults[FLT_ECC_DATA]
        || record_faults[FLT_ECC_CONFIG] || record_faults[FLT_PROGRESS]
        || record_faults[FLT_COUNTER] || record_faults[FLT_READ_ORDER];
    record_status[REC_STATS] = record_stats;
    record_status[REC_TEST_FRAME] = slot_cfg[record_ptr].test;
    record_status[REC_TEST_FAIL] = slot_cfg[record_ptr].test && (record_aborted || crc_differs);
  end

  // Latch CRCs, status and the record word
  logic [31:0] taken_status;

  always_comb begin
    taken_status = '0;
    taken_status[REC_ABORTED] = desc.status_aborted;
    taken_status[REC_BUS_ERROR] = desc.status_read_error;
    taken_status[REC_GRID] = desc.status_grid_valid;
    taken_status[REC_GRID_FRAME_LSB+:TONE_GRID_FRAME_W] = desc.status_grid_frame;
  end

  always_ff @(posedge clk) begin
    if (y_end) begin
      crc_y[input_ptr] <= y_crc;
    end
    if (uv_end) begin
      crc_uv[input_ptr] <= uv_crc;
    end
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      if (status_take[slot]) begin
        corrected_count[slot] <= desc.status_corrected;
        fault_flags[slot]     <= desc.status_faults;
        status_word[slot]     <= taken_status;
        ref_used[slot]        <= desc.status_ref_used;
        ref_failed[slot]      <= desc.status_ref_failed;
      end
    end

    if (record_grant) begin
      status_word[record_ptr] <= record_status;
      fault_flags[record_ptr] <= fault_flags[record_ptr]
          | (FAULT_W'(bus_failed[record_ptr]) << FLT_BUS_ERROR)
          | (FAULT_W'(timed_out[record_ptr]) << FLT_BUS_TIMEOUT);
    end
  end

  // Count each frame's own corrections and errors from its descriptor on.
  // The response-order entry of a record burst is read after that record
  // has been sent, so its correction goes to the next frame's record.
  assign late_parked = late_fixed && !used[!record_ptr];

  always_ff @(posedge clk) begin
    if (rst) begin
      carry_fixed <= '0;
    end else if (|slot_open) begin
      carry_fixed <= '0;
    end else if (late_parked && (carry_fixed != '1)) begin
      carry_fixed <= carry_fixed + 1'b1;
    end
  end

  logic [DMA_SLOTS-1:0][4:0] added;

  always_comb begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      added[slot] = 5'(slot_fixed[slot]) + 5'(late_fixed && used[slot] && (record_ptr != 1'(slot)));
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DMA_SLOTS; slot++) begin
      if (slot_open[slot]) begin
        placed_fixed[slot]  <= 32'(carry_fixed) + 32'(late_parked) + 32'(slot_fixed[slot]);
        placed_broken[slot] <= slot_broken[slot];
      end else begin
        placed_fixed[slot] <= (placed_fixed[slot] > ~32'(added[slot])) ? '1
            : placed_fixed[slot] + 32'(added[slot]);
        placed_broken[slot] <= placed_broken[slot] || slot_broken[slot];
      end
    end
  end

  // Record beats, with what the frame's words reported up to the beat
  logic [31:0] beat_status;
  logic [32:0] beat_corrected;
  logic [FAULT_W-1:0] beat_faults;

  always_comb begin
    beat_status = status_word[beat_slot];
    if (placed_broken[beat_slot]) begin
      beat_status[REC_ABORTED]   = 1'b1;
      beat_status[REC_RECOVERY]  = 1'b1;
      beat_status[REC_TEST_FAIL] = slot_cfg[beat_slot].test;
    end
    beat_corrected = 33'(corrected_count[beat_slot]) + 33'(placed_fixed[beat_slot]);
    beat_faults = fault_flags[beat_slot];
    beat_faults[FLT_ECC_DATA] = beat_faults[FLT_ECC_DATA] || placed_broken[beat_slot];
  end

  // Size word with the reference bits
  logic [31:0] size_word;

  always_comb begin
    size_word = {
      2'b0,
      slot_cfg[beat_slot].exposures,
      slot_cfg[beat_slot].height,
      4'b0,
      slot_cfg[beat_slot].width
    };
    size_word[REC_REF_USED] = ref_used[beat_slot];
    size_word[REC_REF_FAILED] = ref_failed[beat_slot];
  end

  always_comb begin
    if (!beat_phase) begin
      record_beat = {
        crc_uv[beat_slot], crc_y[beat_slot], beat_status, slot_cfg[beat_slot].frame_count
      };
    end else begin
      record_beat = {
        status_word[beat_slot][REC_STATS] ? stats_crc : 32'b0,
        size_word,
        32'(beat_faults),
        beat_corrected[32] ? 32'hFFFF_FFFF : beat_corrected[31:0]
      };
    end
  end

  assign kept_crc_y  = crc_y;
  assign kept_crc_uv = crc_uv;

  // Done, bus error and test frame reports
  always_ff @(posedge clk) begin
    if (rst) begin
      desc.done      <= 1'b0;
      desc.bus_error <= 1'b0;
      test_fault     <= 1'b0;
    end else begin
      desc.done      <= record_done;
      desc.bus_error <= response && response_error;
      test_fault     <= record_grant && record_status[REC_TEST_FAIL] && !record_aborted;
    end
  end

  always_ff @(posedge clk) begin
    if (record_done) begin
      desc.done_tag     <= slot_cfg[response_slot].tag;
      desc.done_aborted <= status_word[response_slot][0] || placed_broken[response_slot];
    end
    if (response && response_error) begin
      desc.error_tag <= slot_cfg[response_slot].tag;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{record_faults[FAULT_W-1:FLT_COUNTER+1], record_faults[FLT_WATCHDOG:FLT_ECC_STAGING]};

endmodule
