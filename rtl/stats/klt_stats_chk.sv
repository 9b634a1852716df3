// Statistics unit checker

module klt_stats_chk (
    input logic            clk,
    input logic            rst,
    input logic            flush,
    input logic            idle,
    input logic            in_valid,
    input logic            in_ready,
    input logic            in_sof,
    input logic            frame_done,
    input logic            complete,
    input logic            complete_waiting,
    input logic            bank_valid,
    input logic            bank,
    input logic            release_bank,
    input logic            rd_en,
    input logic [8:0]      rd_addr,
    input logic [3:0]      corrected,
    input logic            pipe_busy,
    input logic            shadow_load,
    input logic            shadow_full,
    input logic            shadow_last,
    input logic            ram_write,
    input logic            ram_write_bank,
    input logic            ram_read,
    input logic            start,
    input logic            zone_clip,
    input logic            pair_one_bin,
    input logic            zone_inject,
    input logic            hist_inject,
    input logic            zone_read_broken,
    input logic            hist_read_broken,
    input logic            count_broken,
    input logic            hist_free,
    input logic [1:0]      bank_held,
    input logic            move_start,
    input logic            move_reading,
    input logic            move_busy,
    input logic            move_done,
    input logic            move_waiting,
    input logic            count_valid,
    input logic [1:0][7:0] count_bins,
    input logic [1:0][7:0] write_bins,
    input logic [1:0]      writes,
    input logic            hist_ram_write,
    input logic            hist_ram_read,
    input logic            hist_ram_inject,
    input logic [1:0]      hist_corrected
);

  localparam logic [8:0] WORDS = 9'd256;

  // Readout only on a valid bank
  a_read_valid :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> bank_valid)
  else $error("statistics read while bank_valid is low");

  a_release_valid :
  assert property (@(posedge clk) disable iff (rst) release_bank |-> bank_valid)
  else $error("statistics bank released while bank_valid is low");

  a_read_addr :
  assert property (@(posedge clk) disable iff (rst) rd_en |-> rd_addr < WORDS)
  else $error("statistics read address out of range");

  // Hold the shown bank until released
  a_bank_held :
  assert property (@(posedge clk) disable iff (rst)
      bank_valid && !release_bank |=> bank_valid && $stable(
      bank
  ))
  else $error("statistics bank dropped or changed without a release");

  // A frame starts only on an idle unit
  a_sof_idle :
  assert property (@(posedge clk) disable iff (rst || flush) in_valid && in_ready && in_sof |-> idle)
  else $error("frame started while the statistics unit is not idle");

  // Every started frame completes its bank before idle
  logic owed;
  logic handed;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      owed   <= 1'b0;
      handed <= 1'b0;
    end else if (in_valid && in_ready && in_sof && idle) begin
      owed   <= 1'b1;
      handed <= 1'b0;
    end else begin
      if (idle) begin
        owed <= 1'b0;
      end
      if (complete) begin
        handed <= 1'b1;
      end
    end
  end

  a_bank_before_idle :
  assert property (@(posedge clk) disable iff (rst || flush) idle && owed |-> handed)
  else $error("statistics unit idle before the bank of its frame was complete");

  // A normal frame end shows the complete bank
  a_shown_after_done :
  assert property (@(posedge clk) disable iff (rst)
      frame_done && complete_waiting |-> ##[1:2] bank_valid)
  else $error("statistics bank not shown after the frame end");

  // Nothing in flight while idle
  a_idle_empty :
  assert property (@(posedge clk) disable iff (rst) idle |-> !pipe_busy)
  else $error("statistics pipeline busy while idle");

  // A zone row drains before the next one lands
  a_shadow_free :
  assert property (@(posedge clk) disable iff (rst || flush)
      shadow_load |-> !shadow_full || shadow_last)
  else $error("zone row completed before the previous one was written");

  // The DMA never reads the bank being written
  a_bank_port :
  assert property (@(posedge clk) disable iff (rst)
      ram_write && ram_read |-> ram_write_bank != bank)
  else $error("zone bank read and written in one cycle");

  a_corrected :
  assert property (@(posedge clk) disable iff (rst) corrected <= 4'd2)
  else $error("more corrections than codewords in a word");

  // The move owns the histogram RAM
  a_move_free :
  assert property (@(posedge clk) disable iff (rst) move_start || move_busy |-> hist_free)
  else $error("histogram moved while a bank holds the RAM");

  a_hist_port :
  assert property (@(posedge clk) disable iff (rst) hist_ram_write |-> !hist_ram_read)
  else $error("histogram RAM read and written in one cycle");

  a_one_held :
  assert property (@(posedge clk) disable iff (rst) !(&bank_held))
  else $error("two banks complete or shown at once");

  a_move_once :
  assert property (@(posedge clk) disable iff (rst) move_start |-> !move_busy)
  else $error("histogram move started during a move");

  // Histogram parity
  c_hist_inject :
  cover property (@(posedge clk) disable iff (rst) hist_inject);
  c_hist_update_error :
  cover property (@(posedge clk) disable iff (rst) count_broken);
  c_hist_read_error :
  cover property (@(posedge clk) disable iff (rst) hist_read_broken);

  // Flag a broken bin that was written in the cycle before its next update
  logic [1:0] inject_age;

  always_ff @(posedge clk) begin
    if (rst) begin
      inject_age <= '0;
    end else begin
      inject_age <= {inject_age[0], hist_inject};
    end
  end

  c_hist_next_update :
  cover property (@(posedge clk) disable iff (rst) inject_age[1] && count_broken);

  // Flag a bin read while the pair ahead writes it
  logic forwarded;

  always_comb begin
    forwarded = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int other = 0; other < 2; other++) begin
        if (count_valid && writes[other] && write_bins[other] == count_bins[lane]) begin
          forwarded = 1'b1;
        end
      end
    end
  end

  c_hist_forward :
  cover property (@(posedge clk) disable iff (rst) forwarded);

  // Histogram move and RAM bank
  logic move_checked;

  always_ff @(posedge clk) begin
    if (rst) begin
      move_checked <= 1'b0;
    end else begin
      move_checked <= move_reading;
    end
  end

  c_hist_move :
  cover property (@(posedge clk) disable iff (rst) move_done);
  c_hist_move_wait :
  cover property (@(posedge clk) disable iff (rst) move_waiting);
  c_hist_move_error :
  cover property (@(posedge clk) disable iff (rst) move_checked && count_broken);
  c_hist_ram_inject :
  cover property (@(posedge clk) disable iff (rst) hist_ram_inject);
  c_hist_corrected :
  cover property (@(posedge clk) disable iff (rst) hist_corrected != '0);

  // Zone bank
  c_zone_inject :
  cover property (@(posedge clk) disable iff (rst) zone_inject);
  c_zone_corrected :
  cover property (@(posedge clk) disable iff (rst) corrected != '0);
  c_zone_read_error :
  cover property (@(posedge clk) disable iff (rst) zone_read_broken);

  // Counting corners
  c_pair_one_bin :
  cover property (@(posedge clk) disable iff (rst) pair_one_bin);
  c_zone_clip :
  cover property (@(posedge clk) disable iff (rst) zone_clip);

  // Banks meeting the readout
  c_start_reading :
  cover property (@(posedge clk) disable iff (rst) start && rd_en);
  c_read_release :
  cover property (@(posedge clk) disable iff (rst) rd_en && release_bank);
  c_flush_shown :
  cover property (@(posedge clk) disable iff (rst) flush && bank_valid);

endmodule
