// Formal harness for jdb_reorder: reservations and the ownership of the two symbol banks
module jdb_reorder_formal
  import jdb_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input chan_state_e          i_state,
    input logic   [EPOCH_W-1:0] i_epoch,
    input logic                 i_fft_valid,
    input logic                 i_fft_first,
    input logic                 i_fft_last,
    input sc_index_t            i_fft_bin_num,
    input iq18_t                i_fft_bin,
    input frame_tag_t           i_fft_tag,
    input logic                 i_fft_discard,
    input logic                 i_fft_sat,
    input logic                 i_admit,
    input logic                 i_p1_done,
    input logic                 i_p1_rd_en,
    input sc_index_t            i_p1_rd_addr,
    input logic                 i_p2_space_ok
);

  localparam int BANKS = 2;

  // Encodings of the bank and pass states, in declaration order
  localparam logic [2:0] BANK_FREE = 3'd0;
  localparam logic [2:0] BANK_FILL = 3'd1;
  localparam logic [2:0] BANK_QUEUED = 3'd2;
  localparam logic [2:0] BANK_PASS = 3'd3;
  localparam logic [1:0] PASS_IDLE = 2'd0;
  localparam logic [1:0] PASS_ONE = 2'd1;

  logic bank_avail;
  logic p1_start;
  frame_tag_t p1_tag;
  iq18_t p1_rd_data;
  logic p2_start;
  frame_tag_t p2_tag;
  logic p2_emit;
  p2_beat_t p2_issue;
  p2_beat_t p2_beat;
  logic p2_done;
  logic pass_busy;
  logic sym_done;
  logic sym_done_bank;
  logic bank_collision;
  logic frame_cut;
  logic fft_saturation;

  jdb_reorder #(
      .CHANNEL(0)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (i_state),
      .i_epoch         (i_epoch),
      .i_fft_valid     (i_fft_valid),
      .i_fft_first     (i_fft_first),
      .i_fft_last      (i_fft_last),
      .i_fft_bin_num   (i_fft_bin_num),
      .i_fft_bin       (i_fft_bin),
      .i_fft_tag       (i_fft_tag),
      .i_fft_discard   (i_fft_discard),
      .i_fft_sat       (i_fft_sat),
      .i_admit         (i_admit),
      .o_bank_avail    (bank_avail),
      .o_p1_start      (p1_start),
      .o_p1_tag        (p1_tag),
      .i_p1_done       (i_p1_done),
      .i_p1_rd_en      (i_p1_rd_en),
      .i_p1_rd_addr    (i_p1_rd_addr),
      .o_p1_rd_data    (p1_rd_data),
      .o_p2_start      (p2_start),
      .o_p2_tag        (p2_tag),
      .o_p2_emit       (p2_emit),
      .o_p2_issue      (p2_issue),
      .o_p2_beat       (p2_beat),
      .i_p2_space_ok   (i_p2_space_ok),
      .o_p2_done       (p2_done),
      .o_pass_busy     (pass_busy),
      .o_sym_done      (sym_done),
      .o_sym_done_bank (sym_done_bank),
      .o_bank_collision(bank_collision),
      .o_frame_cut     (frame_cut),
      .o_fft_saturation(fft_saturation)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // FFT frames do not overlap, and frames of either channel and discarded ones all count
  logic in_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
    end else if (i_fft_valid && i_fft_first) begin
      in_frame_r <= !i_fft_last;
    end else if (i_fft_valid && i_fft_last) begin
      in_frame_r <= 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n && i_fft_valid && i_fft_first) begin
      assume (!in_frame_r && !i_fft_last);
    end
  end

  // The scheduler admits only on o_bank_avail
  always_comb begin
    if (i_rst_n && i_admit) begin
      assume (bank_avail);
    end
  end

  // Pass 1 reads and ends only while it runs
  logic p1_on;
  logic p1_active_r;

  assign p1_on = p1_start || p1_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_active_r <= 1'b0;
    end else begin
      p1_active_r <= p1_on && !i_p1_done;
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (!i_p1_done || p1_on);
      assume (!i_p1_rd_en || p1_on);
    end
  end

  // Bank census
  logic [1:0] free_banks;
  logic [1:0] fill_banks;
  logic [1:0] queued_banks;
  logic [1:0] pass_banks;

  always_comb begin
    free_banks = '0;
    fill_banks = '0;
    queued_banks = '0;
    pass_banks = '0;
    for (int b = 0; b < BANKS; b++) begin
      case (u_dut.bank_state_r[b])
        BANK_FREE:   free_banks = free_banks + 1'b1;
        BANK_FILL:   fill_banks = fill_banks + 1'b1;
        BANK_QUEUED: queued_banks = queued_banks + 1'b1;
        BANK_PASS:   pass_banks = pass_banks + 1'b1;
        default: ;
      endcase
    end
  end

  // A 4K bank in its last beats of fill with nothing ahead of it, or at the queue head with
  // the sequencer idle
  logic leaving;

  assign leaving = (u_dut.bank_state_r[u_dut.frame_bank_r] == BANK_FILL
      && u_dut.bank_tag_r[u_dut.frame_bank_r].mode == FFT_4K
      && u_dut.fill_left_r < 13'd64 && u_dut.pass_state_r == PASS_IDLE && !u_dut.pass_valid)
      || (u_dut.pass_valid && u_dut.pass_state_r == PASS_IDLE
      && u_dut.bank_tag_r[u_dut.pass_head].mode == FFT_4K);

  // Properties
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      // Reservations
      // One reservation more only while a 4K bank is about to start its pass
      assert (32'(u_dut.res_count_r) + 32'(fill_banks) + 32'(queued_banks)
          <= BANKS + 32'(leaving));
      assert (!u_dut.res_pop || u_dut.bank_state_r[u_dut.res_bank] == BANK_FREE);

      // One state and one owner per bank
      assert (32'(free_banks) + 32'(fill_banks) + 32'(queued_banks) + 32'(pass_banks) == BANKS);
      assert (fill_banks <= 2'd1);
      assert (pass_banks <= 2'd1);
      assert (!u_dut.frame_on_r || u_dut.bank_state_r[u_dut.frame_bank_r] == BANK_FILL);
      assert (!u_dut.wr_en_r || u_dut.bank_state_r[u_dut.wr_bank_r] == BANK_FILL);

      // Pass queue and sequencer
      assert (u_dut.pass_count == queued_banks);
      assert (!u_dut.pass_valid || u_dut.bank_state_r[u_dut.pass_head] == BANK_QUEUED);
      assert ((u_dut.pass_state_r == PASS_IDLE) == (pass_banks == '0));
      assert (u_dut.pass_state_r == PASS_IDLE ||
              u_dut.bank_state_r[u_dut.pass_bank_r] == BANK_PASS);
      assert (p1_on == (u_dut.pass_state_r == PASS_ONE));
      assert (!u_dut.rd_en || !u_dut.ram_we[u_dut.pass_bank_r]);
    end
  end

endmodule
