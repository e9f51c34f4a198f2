// Retransmit buffer unit testbench

module tb_rtx;
  import yl_pkg::*;
  import tb_rtx_pkg::*;

  logic clk = 1'b0;

  always #5 clk = !clk;

  tb_rtx_if vif (.clk(clk));

  yl_rtx #(
      .NumSessions(NUM_SESSIONS)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (vif.rst_n),
      .tick_i                 (vif.tick),
      .cfg_i                  (vif.cfg),
      .cmd_i                  (vif.cmd),
      .rec_status_i           (vif.rec_status),
      .tmr_status_i           (vif.tmr_status),
      .ing_valid_i            (vif.ing_valid),
      .ing_i                  (vif.ing),
      .ing_ready_o            (vif.ing_ready),
      .ord_commit_i           (vif.ord_commit),
      .spec_commit_i          (vif.spec_commit),
      .tx_note_i              (vif.tx_note),
      .ack_note_i             (vif.ack_note),
      .wnd_refused_i          (vif.wnd_refused),
      .bank_rd_valid_i        (vif.bank_rd_valid),
      .bank_rd_i              (vif.bank_rd),
      .bank_rd_ready_o        (vif.bank_rd_ready),
      .bank_rd_data_valid_o   (vif.bank_rd_data_valid),
      .bank_rd_data_o         (vif.bank_rd_data),
      .cap_wr_i               (vif.cap_wr),
      .unsent_valid_o         (vif.unsent_valid),
      .unsent_len_o           (vif.unsent_len),
      .unsent_sum_o           (vif.unsent_sum),
      .bank_free_o            (vif.bank_free),
      .rec_free_o             (vif.rec_free),
      .rtx_req_valid_o        (vif.rtx_req_valid),
      .rtx_req_o              (vif.rtx_req),
      .rtx_req_pop_i          (vif.rtx_req_pop),
      .rtx_withdrawn_i        (vif.rtx_withdrawn),
      .rtx_withdrawn_session_i(vif.rtx_withdrawn_session),
      .rtx_busy_o             (vif.rtx_busy),
      .back_done_o            (vif.back_done),
      .tmr_evt_o              (vif.tmr_evt),
      .evt_o                  (vif.evt)
  );

  initial begin
    tb_env env;
    vif.cfg = '0;
    env = new(vif);
    env.run();
  end

endmodule
