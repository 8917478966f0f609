// APB register block assertions

module srr_apb_regs_checker
  import srr_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input srr_apb_req_t       apb_req_i,
    input srr_apb_rsp_t       apb_rsp_o,
    input srr_config_t        cfg_o,
    input srr_command_t       apb_seq_command_o,
    input logic               window_open,
    input logic               seq_apb_escalated_i,
    input logic         [3:0] irq_status_q,
    input logic         [3:0] irq_enable_q,
    input logic               irq_o,
    input logic               log_valid_q,
    input logic               log_clear,
    input srr_addr_t          log_addr_q
);

  // Fields checked elsewhere
  logic unused_fields;
  assign unused_fields = ^{apb_req_i, apb_rsp_o, cfg_o};

  // No wait state for a transfer whose setup phase is out of reset
  pready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable ##1 apb_req_i.psel && apb_req_i.penable
    |-> apb_rsp_o.pready);

  // At most one command per cycle
  command_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(apb_seq_command_o));

  // Mode, interval and regions change only inside the configuration window
  mode_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      cfg_o.mode
  ) |-> $past(
      window_open
  ));
  interval_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      cfg_o.interval
  ) |-> $past(
      window_open
  ));
  region_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      cfg_o.region
  ) |-> $past(
      window_open
  ));

  // Configuration stays in its legal range
  interval_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_o.interval >= IntervalWidth'(IntervalMin) && cfg_o.interval <= IntervalWidth'(IntervalMax));
  watermark_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cfg_o.watermark >= OccupancyWidth'(1) && cfg_o.watermark <= OccupancyWidth'(JournalEntries));

  // Interrupt follows the enabled status bits and escalation
  irq_function :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == (|(irq_status_q & irq_enable_q) || seq_apb_escalated_i));

  // The error log holds its first entry until software clears it
  log_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_valid_q && !log_clear |=> log_valid_q && $stable(
      log_addr_q
  ));

endmodule
