// Sequencer slip repair formal harness

module pkd_seq_in_fv (
    clk,
    rst_n,
    fsc_t2_cnt,
    fsc_t2_i,
    fsc_t2_q,
    fsc_t2_tag,
    fsc_t2_mid,
    fsc_t2_slip,
    fsc_t2_pos,
    watch
);

  `include "pkd_defs.vh"

  // Types, descriptors and frame layout only steer the tags of placeholders, which are not checked
  // here, so they are tied to a small frame. Its 16 symbols let a 4-bit count follow the frame
  // position, which decides the pushes of skips and dropped items.

  localparam integer IDX_W = 6;
  localparam integer ENTRY_W = 36;
  localparam integer FLIGHT_MAX = 8;

  input wire clk;
  input wire rst_n;
  input wire fsc_t2_cnt;
  input wire [PKD_SMP_W-1:0] fsc_t2_i;
  input wire [PKD_SMP_W-1:0] fsc_t2_q;
  input wire fsc_t2_tag;
  input wire fsc_t2_mid;
  input wire [PKD_SLIP_W-1:0] fsc_t2_slip;
  input wire [PKD_POS_W-1:0] fsc_t2_pos;
  input wire [IDX_W-1:0] watch;

  wire seq_in_wd_valid;
  wire [63:0] seq_in_wd_data;
  wire [3:0] seq_in_wd_tag;
  wire [3:0] seq_in_wd_type;
  wire [3:0] seq_in_wd_desc;
  wire seq_in_wd_fs;
  wire seq_in_wd_fl;
  wire [3:0] seq_in_wd_mark;
  wire seq_in_end;
  wire seq_in_busy;
  wire seq_in_lost;
  wire seq_in_ovf;

  pkd_seq_in #(
      .LANES(1)
  ) u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .fsc_t2_cnt       (fsc_t2_cnt),
      .fsc_t2_i         (fsc_t2_i),
      .fsc_t2_q         (fsc_t2_q),
      .fsc_t2_tag       (fsc_t2_tag),
      .fsc_t2_mid       (fsc_t2_mid),
      .fsc_t2_slip      (fsc_t2_slip),
      .fsc_t2_type      (PKD_TYPE_DATA),
      .fsc_t2_pos       (fsc_t2_pos),
      .fsc_t2_desc      (4'd0),
      .fsc_lock         (1'b1),
      .cfg_qshift       (4'd0),
      .cfg_frame_len    (16'd16),
      .cfg_uw_len       (8'd4),
      .cfg_hdr_len      (8'd2),
      .cfg_pilot_len    (8'd2),
      .cfg_pilot_spacing(16'd4),
      .seq_start_ok     (1'b1),
      .seq_restart      (1'b0),
      .seq_in_wd_valid  (seq_in_wd_valid),
      .seq_in_wd_data   (seq_in_wd_data),
      .seq_in_wd_tag    (seq_in_wd_tag),
      .seq_in_wd_type   (seq_in_wd_type),
      .seq_in_wd_desc   (seq_in_wd_desc),
      .seq_in_wd_fs     (seq_in_wd_fs),
      .seq_in_wd_fl     (seq_in_wd_fl),
      .seq_in_wd_mark   (seq_in_wd_mark),
      .seq_in_end       (seq_in_end),
      .seq_in_busy      (seq_in_busy),
      .seq_in_lost      (seq_in_lost),
      .seq_in_ovf       (seq_in_ovf)
  );

  // Start in reset
  reg fv_init = 1'b1;
  always @(posedge clk) fv_init <= 1'b0;

  // Items alternate between on-time and midpoint, samples stay inside INT8 at a shift of 0
  reg  expect_mid;
  wire item = fsc_t2_cnt;

  always @(*) begin
    assume (rst_n == !fv_init);
    if (item) begin
      assume (fsc_t2_mid == expect_mid);
      assume (fsc_t2_i[15:7] == {9{fsc_t2_i[7]}} && fsc_t2_q[15:7] == {9{fsc_t2_q[7]}});
      if (fsc_t2_mid) assume (fsc_t2_slip == PKD_SLIP_NONE);
    end
  end

  // Expected entries, numbered in stream order, with one of them chosen at random to follow
  // An entry is {insert mark, skip mark, tags, midpoint sample, on-time sample}.
  reg [IDX_W-1:0] watch_hold;

  always @(posedge clk) watch_hold <= watch;
  always @(*) if (!fv_init) assume (watch == watch_hold);

  reg running;
  reg ins_pend;
  reg [3:0] frame_pos;
  reg [15:0] on_smp;
  reg on_tag;
  reg [1:0] on_slip;
  reg on_pos0;
  reg [IDX_W-1:0] in_idx;
  reg [IDX_W-1:0] out_idx;
  reg rec_vld;
  reg [ENTRY_W-1:0] rec;

  reg [1:0] push_n;
  reg [ENTRY_W-1:0] push_0;
  reg [ENTRY_W-1:0] push_1;
  reg next_running;
  reg next_ins;
  wire [15:0] item_smp = {fsc_t2_q[7:0], fsc_t2_i[7:0]};
  wire [ENTRY_W-1:0] real_entry = {1'b0, 1'b0, fsc_t2_tag, on_tag, item_smp, on_smp};
  wire [ENTRY_W-1:0] hold_entry = {1'b0, 1'b1, 2'b11, 32'd0};

  always @(*) begin
    push_n = 2'd0;
    push_0 = {ENTRY_W{1'b0}};
    push_1 = {ENTRY_W{1'b0}};
    next_running = running;
    next_ins = ins_pend;
    if (item && fsc_t2_mid) begin
      if (!running) begin
        if (on_pos0 && on_slip != PKD_SLIP_INSERT && on_slip != PKD_SLIP_DROP) begin
          next_running = 1'b1;
          next_ins = 1'b0;
          push_n = 2'd1;
          push_0 = real_entry;
        end
      end else if (on_slip == PKD_SLIP_INSERT) begin
        next_ins = 1'b1;
      end else if (on_slip == PKD_SLIP_SKIP && on_pos0 && frame_pos == 4'd0) begin
        // The missing symbol ended a dropped frame
        push_n   = 2'd1;
        push_0   = real_entry | {ins_pend, {(ENTRY_W - 1) {1'b0}}};
        next_ins = 1'b0;
      end else if (on_slip == PKD_SLIP_SKIP) begin
        push_n   = 2'd2;
        push_0   = hold_entry | {ins_pend, {(ENTRY_W - 1) {1'b0}}};
        push_1   = real_entry;
        next_ins = 1'b0;
      end else if (on_slip == PKD_SLIP_DROP) begin
        // A dropped frame completes a short frame before it with one placeholder
        if (frame_pos != 4'd0) begin
          push_n   = 2'd1;
          push_0   = hold_entry | {ins_pend, {(ENTRY_W - 1) {1'b0}}};
          next_ins = 1'b0;
        end
      end else begin
        push_n   = 2'd1;
        push_0   = real_entry | {ins_pend, {(ENTRY_W - 1) {1'b0}}};
        next_ins = 1'b0;
      end
    end
  end

  // Output entries of the current word
  wire [ENTRY_W-1:0] out_0 = {
    seq_in_wd_mark[1], seq_in_wd_mark[0], seq_in_wd_tag[1:0], seq_in_wd_data[31:0]
  };
  wire [ENTRY_W-1:0] out_1 = {
    seq_in_wd_mark[3], seq_in_wd_mark[2], seq_in_wd_tag[3:2], seq_in_wd_data[63:32]
  };
  wire out_hit_0 = seq_in_wd_valid && (out_idx == watch);
  wire out_hit_1 = seq_in_wd_valid && (out_idx + 1'b1 == watch);
  wire in_hit_0 = (push_n != 2'd0) && (in_idx == watch);
  wire in_hit_1 = (push_n == 2'd2) && (in_idx + 1'b1 == watch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_mid <= 1'b0;
      running <= 1'b0;
      ins_pend <= 1'b0;
      frame_pos <= 4'd0;
      in_idx <= {IDX_W{1'b0}};
      out_idx <= {IDX_W{1'b0}};
      rec_vld <= 1'b0;
      rec <= {ENTRY_W{1'b0}};
      on_smp <= 16'd0;
      on_tag <= 1'b0;
      on_slip <= 2'd0;
      on_pos0 <= 1'b0;
    end else begin
      if (item) expect_mid <= !fsc_t2_mid;
      if (item && !fsc_t2_mid) begin
        on_smp  <= item_smp;
        on_tag  <= fsc_t2_tag;
        on_slip <= fsc_t2_slip;
        on_pos0 <= fsc_t2_pos == {PKD_POS_W{1'b0}};
      end
      running <= next_running;
      ins_pend <= next_ins;
      frame_pos <= running ? frame_pos + {2'd0, push_n} : {2'd0, push_n};
      in_idx <= in_idx + {{(IDX_W - 2) {1'b0}}, push_n};
      if (seq_in_wd_valid) out_idx <= out_idx + 2'd2;
      if (in_hit_0) begin
        rec_vld <= 1'b1;
        rec <= push_0;
      end else if (in_hit_1) begin
        rec_vld <= 1'b1;
        rec <= push_1;
      end else if (out_hit_0 || out_hit_1) begin
        rec_vld <= 1'b0;
      end
    end
  end

  // Properties
  wire [IDX_W-1:0] in_flight = in_idx - out_idx;

  always @(posedge clk) begin
    if (rst_n && !fv_init) begin
      // Every entry leaves once, in order, with its samples, tags and marks
      if (out_hit_0) assert (rec_vld && out_0 == rec);
      if (out_hit_1) assert (rec_vld && out_1 == rec);
      assert (in_flight <= FLIGHT_MAX);
      assert (!seq_in_ovf);
    end
  end

endmodule
