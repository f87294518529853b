// Sequencer model test, LEAD above STEP

module tb_seq_model_lead;

  parameter integer LANES = 1;

  tb_seq_model #(.LANES(LANES)) u_model ();

endmodule
