// ADC source from a vector file

module pkd_tb_adc #(
    parameter integer LANES = 4,
    parameter integer ADC_W = 12
) (
    input  logic                   clk,
    output logic                   adc_valid,
    output logic [ADC_W*LANES-1:0] adc_i,
    output logic [ADC_W*LANES-1:0] adc_q
);

  // Playback state
  int file = 0;
  bit running = 1'b0;
  bit loop = 1'b0;
  int gap_percent = 0;
  string path;
  longint clocks_sent = 0;
  longint passes = 0;
  int pause_left = 0;

  initial begin
    adc_valid = 1'b0;
    adc_i = '0;
    adc_q = '0;
  end

  // Open a file of {adc_q, adc_i} hex words, one per clock
  task automatic play(input string file_path, input bit repeat_file, input int gaps);
    if (file != 0) $fclose(file);
    path = file_path;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open ADC vector file %s", path);
      $fatal(1, "adc file");
    end
    loop = repeat_file;
    gap_percent = gaps;
    running = 1'b1;
  endtask

  // Stop driving samples
  task automatic stop();
    running = 1'b0;
  endtask

  // Hold adc_valid low for exactly this many clocks from the next edge, then go on in the file
  task automatic pause(input int clocks);
    pause_left = clocks;
  endtask

  function automatic bit finished();
    return !running;
  endfunction

  // Drive one clock from the file, rewinding at its end when looping
  always @(posedge clk) begin
    logic [2*ADC_W*LANES-1:0] word;
    int got;
    adc_valid <= 1'b0;
    if (pause_left > 0) begin
      pause_left--;
    end else if (running && ($urandom_range(99) >= gap_percent)) begin
      got = $fscanf(file, "%h\n", word);
      if (got != 1 && loop) begin
        void'($rewind(file));
        passes++;
        got = $fscanf(file, "%h\n", word);
      end
      if (got != 1) begin
        running = 1'b0;
      end else begin
        adc_valid <= 1'b1;
        adc_i <= word[ADC_W*LANES-1:0];
        adc_q <= word[2*ADC_W*LANES-1:ADC_W*LANES];
        clocks_sent++;
      end
    end
  end

endmodule
