// Transmit MAC netlist testbench

`timescale 1ns / 1ps

module tb_mac_tx;

  localparam integer MaxWords = 4096;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  reg tx_start = 1'b0;
  reg tx_word_valid = 1'b0;
  reg [72:0] tx_word = 73'd0;
  reg [72:0] words [0:MaxWords-1];

  wire start_ok_next;
  wire spec_on_wire;
  wire [1:0] tx_end;
  wire [63:0] txd;
  wire [7:0] txc;

  integer lane_file;
  integer cycle = 0;
  integer index = 0;
  integer frames = 0;
  integer reset_cycles = 0;

  yl_mac_tx dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .tx_start_i     (tx_start),
    .tx_start_spec_i(1'b0),
    .tx_word_valid_i(tx_word_valid),
    .tx_word_i      (tx_word),
    .late_merge_i   (72'd0),
    .abort_i        (1'b0),
    .start_ok_next_o(start_ok_next),
    .spec_on_wire_o (spec_on_wire),
    .tx_end_o       (tx_end),
    .xgmii_txd_o    (txd),
    .xgmii_txc_o    (txc)
  );

  always #1.1765 clk = ~clk;

  // Record every output once a cycle
  always @(negedge clk) begin
    $fdisplay(lane_file, "%0d %b %b %b %b %h %h", cycle, rst_n, start_ok_next, spec_on_wire,
              tx_end, txc, txd);
    cycle = cycle + 1;
  end

  // Hold reset, then stream each frame at the first legal start
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    $readmemh("words.hex", words);
    lane_file = $fopen("lane.txt", "w");
    $display("gate yl_mac_tx: clocking from unknown state, then reset for %0d cycles", reset_cycles);
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    #0.2 rst_n = 1'b1;

    while (words[index] !== 73'bx && index < MaxWords) begin
      @(posedge clk);
      #0.2;
      if (start_ok_next === 1'b1) begin
        @(posedge clk);
        #0.2 tx_start = 1'b1;
        tx_word_valid = 1'b1;
        tx_word = words[index];
        index = index + 1;
        @(posedge clk);
        #0.2 tx_start = 1'b0;
        while (tx_word[72] !== 1'b1) begin
          tx_word = words[index];
          index = index + 1;
          @(posedge clk);
          #0.2;
        end
        tx_word_valid = 1'b0;
        tx_word = 73'd0;
        frames = frames + 1;
      end
    end

    repeat (40) @(posedge clk);
    $display("gate yl_mac_tx: sent %0d frames in %0d cycles", frames, cycle);
    $fclose(lane_file);
    $finish;
  end

endmodule
