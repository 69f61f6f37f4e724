// Status inputs of the update engine that other units drive, held idle
module ar_upd_tb_stat (
    input logic      init_done,
          ar_stat_if stat
);
  assign stat.kick_bound = 8'd10;
  assign stat.init_done = init_done;
  assign stat.ecc_sbe = '0;
  assign stat.ecc_dbe = '0;
  assign stat.ecc_table = '0;
  assign stat.ecc_addr = '0;
  assign stat.key_accepted = '0;
  assign stat.result_sent = '0;
  assign stat.wave_slot = '0;
  assign stat.default_answer = '0;
  assign stat.error_punt = '0;
  assign stat.scrub_interval = '0;

endmodule
