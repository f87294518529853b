// Matched-filter command player

module tb_mf_player;
  parameter integer LANES = 4;

  localparam integer CNT_W = $clog2(LANES + 1);
  localparam integer WATCHDOG = 2000000;
  localparam integer OP_ADDR = 0;
  localparam integer OP_DATA = 1;
  localparam integer OP_COMMIT = 2;
  localparam integer OP_CLEAR = 3;

  reg                    clk = 1'b0;
  reg                    rst_n = 1'b0;
  reg     [   CNT_W-1:0] dec_smp_cnt = '0;
  reg     [LANES*16-1:0] dec_smp_i = '0;
  reg     [LANES*16-1:0] dec_smp_q = '0;
  reg     [   LANES-1:0] dec_smp_tag = '0;
  wire    [   CNT_W-1:0] mf_smp_cnt;
  wire    [LANES*16-1:0] mf_smp_i;
  wire    [LANES*16-1:0] mf_smp_q;
  wire    [   LANES-1:0] mf_smp_tag;
  reg     [        31:0] reg_mf_cfg = 32'h0000_4040;
  reg     [        95:0] reg_mf_ctl = '0;
  reg     [         2:0] reg_mf_ctl_wr = '0;
  wire    [        95:0] mf_stat;
  wire    [         2:0] mf_evt_ovf;
  wire                   mf_blk;
  reg                    reg_cmt_front = 1'b0;

  int                    op_kind                    [$];
  int                    op_a                       [$];
  int                    op_b                       [$];
  bit                    commit_req = 0;
  longint                cycle = 0;
  longint                port_count = 0;
  int                    stim;
  int                    log_file;

  pkd_mf #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_smp_cnt  (dec_smp_cnt),
      .dec_smp_i    (dec_smp_i),
      .dec_smp_q    (dec_smp_q),
      .dec_smp_tag  (dec_smp_tag),
      .mf_smp_cnt   (mf_smp_cnt),
      .mf_smp_i     (mf_smp_i),
      .mf_smp_q     (mf_smp_q),
      .mf_smp_tag   (mf_smp_tag),
      .reg_mf_cfg   (reg_mf_cfg),
      .reg_mf_ctl   (reg_mf_ctl),
      .reg_mf_ctl_wr(reg_mf_ctl_wr),
      .mf_stat      (mf_stat),
      .mf_evt_ovf   (mf_evt_ovf),
      .mf_blk       (mf_blk),
      .reg_cmt_front(reg_cmt_front),
      .fe_input_idle(1'b0),
      .mf_input_idle()
  );

  always #1 clk = ~clk;

  // Model the FRONT commit of the register block
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (!rst_n) begin
      reg_cmt_front <= 1'b0;
      port_count    <= 0;
    end else begin
      port_count <= port_count + dec_smp_cnt;
      if (commit_req && mf_blk) begin
        commit_req    <= 0;
        reg_cmt_front <= 1'b1;
        $fdisplay(log_file, "C %0d %0d", cycle, port_count);
      end else begin
        reg_cmt_front <= 1'b0;
      end
    end
  end

  // Log every input beat
  always @(posedge clk) begin
    if (rst_n && dec_smp_cnt != 0) begin
      $fdisplay(log_file, "I %0d %0d", cycle, dec_smp_cnt);
    end
  end

  // Log every output sample
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        shortint out_i;
        shortint out_q;
        out_i = mf_smp_i[16*lane+:16];
        out_q = mf_smp_q[16*lane+:16];
        if (lane < mf_smp_cnt) begin
          $fdisplay(log_file, "O %0d %0d %0d %0d", cycle, out_i, out_q, mf_smp_tag[lane]);
        end
      end
    end
  end

  // Drive one clock of input and at most one register write
  task automatic step(input int cnt, input int values[]);
    @(negedge clk);
    dec_smp_cnt = cnt[CNT_W-1:0];
    for (int lane = 0; lane < LANES; lane++) begin
      dec_smp_i[16*lane+:16] = values[3*lane][15:0];
      dec_smp_q[16*lane+:16] = values[3*lane+1][15:0];
      dec_smp_tag[lane] = values[3*lane+2][0];
    end
    reg_mf_ctl_wr = '0;
    if (op_kind.size() > 0) begin
      int kind = op_kind.pop_front();
      int a = op_a.pop_front();
      int b = op_b.pop_front();
      case (kind)
        OP_ADDR: begin
          reg_mf_ctl[31:0] = a;
          reg_mf_ctl_wr[0] = 1'b1;
        end
        OP_DATA: begin
          reg_mf_ctl[63:32] = {b[15:0], a[15:0]};
          reg_mf_ctl_wr[1]  = 1'b1;
        end
        OP_CLEAR: begin
          reg_mf_ctl[95:64] = 32'd1;
          reg_mf_ctl_wr[2]  = 1'b1;
        end
        default: commit_req = 1;
      endcase
    end
  endtask

  task automatic idle(input int clocks);
    int zeros[] = new[3 * LANES];
    for (int n = 0; n < clocks; n++) begin
      step(0, zeros);
    end
  endtask

  initial begin
    string  command;
    int     code;
    int     value;
    int     cnt;
    int     values  [];
    longint beats;
    beats    = 0;
    values   = new[3 * LANES];
    stim     = $fopen("stim.txt", "r");
    log_file = $fopen("mf_log.txt", "w");
    if (stim == 0) begin
      $display("TEST FAILED: stim.txt missing");
      $fatal(1);
    end
    $display("tb: playing stim.txt with LANES=%0d", LANES);
    forever begin
      code = $fscanf(stim, "%s", command);
      if (code != 1) begin
        $display("TEST FAILED: stimulus ended without E");
        $fatal(1);
      end
      if (command == "B") begin
        code = $fscanf(stim, "%d", cnt);
        for (int n = 0; n < 3 * LANES; n++) begin
          code = $fscanf(stim, "%d", values[n]);
        end
        step(cnt, values);
        beats++;
      end else if (command == "R") begin
        code = $fscanf(stim, "%d", value);
        $display("tb: reset for %0d clocks at cycle %0d after %0d beats", value, cycle, beats);
        @(negedge clk);
        rst_n = 1'b0;
        op_kind.delete();
        op_a.delete();
        op_b.delete();
        commit_req = 0;
        $fdisplay(log_file, "X %0d", cycle);
        idle(value);
        @(negedge clk);
        rst_n = 1'b1;
      end else if (command == "W") begin
        code = $fscanf(stim, "%d", value);
        idle(value);
      end else if (command == "G") begin
        code = $fscanf(stim, "%d", value);
        reg_mf_cfg = value;
      end else if (command == "A") begin
        code = $fscanf(stim, "%d", value);
        op_kind.push_back(OP_ADDR);
        op_a.push_back(value);
        op_b.push_back(0);
      end else if (command == "D") begin
        code = $fscanf(stim, "%d %d", value, cnt);
        op_kind.push_back(OP_DATA);
        op_a.push_back(value);
        op_b.push_back(cnt);
      end else if (command == "K") begin
        $display("tb: commit queued at cycle %0d", cycle);
        op_kind.push_back(OP_COMMIT);
        op_a.push_back(0);
        op_b.push_back(0);
      end else if (command == "P") begin
        op_kind.push_back(OP_CLEAR);
        op_a.push_back(0);
        op_b.push_back(0);
      end else if (command == "E") begin
        code = $fscanf(stim, "%d", value);
        idle(value);
        $fdisplay(log_file, "S %0d %0d", mf_stat[40:32], mf_stat[3]);
        $fclose(log_file);
        $display("tb: %0d beats played, peak occupancy %0d samples", beats, mf_stat[40:32]);
        if (mf_stat[3]) begin
          $display("TEST FAILED: output buffer overflow flagged");
          $fatal(1);
        end
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED: unknown command %s", command);
        $fatal(1);
      end
    end
  end

endmodule
