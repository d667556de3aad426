// Reference selection, switch causes and channel resets of the second uplink channel

// The rule of the specification, Reference selection: the reference moves only in a decision
// clock, and under the automatic policy outside a take only to a channel in lock.
module rbx_refsel_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       cfg_load,
    input logic       cfg_reload,
    input logic [1:0] src_mode,
    input logic [1:0] mode,
    input logic       lock0,
    input logic       lock1,
    input logic       ref_sel,
    input logic       ref_change
);

  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) chk_reset_seen <= 1'b1;

  int unsigned fail_count = 0;

  wire lock_other = ref_sel ? lock0 : lock1;
  wire lock_active = ref_sel ? lock1 : lock0;

  logic sel_q = 1'b0;
  logic change_q = 1'b0;
  logic valid_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && valid_q && ((ref_sel != sel_q) != change_q)) begin
      fail_count++;
      $error("rbx_refsel_chk: reference moved without a decision clock, or stayed after one");
    end
    sel_q <= ref_sel;
    change_q <= ref_change;
    valid_q <= rst_n && chk_reset_seen;
  end

  a_auto_to_locked :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ref_change && !cfg_load && mode == 2'd2 |-> lock_other && !lock_active)
  else begin
    fail_count++;
    $error("rbx_refsel_chk: automatic switch to a channel out of lock or away from a locked reference");
  end

  a_fixed_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cfg_load && mode != 2'd2 |-> !ref_change)
  else begin
    fail_count++;
    $error("rbx_refsel_chk: a fixed policy moved the reference outside a take");
  end

  c_take_channel0 :
  cover property (@(posedge clk) cfg_load && !cfg_reload && src_mode == 2'd0);

  c_take_channel1 :
  cover property (@(posedge clk) cfg_load && !cfg_reload && src_mode == 2'd1);

  c_take_auto :
  cover property (@(posedge clk) cfg_load && !cfg_reload && src_mode == 2'd2);

  c_auto_switch :
  cover property (@(posedge clk) ref_change && !cfg_load && mode == 2'd2);

endmodule

// the causes that start a switch's divider run in the turnaround NCO
module rbx_xnco_switch_chk (
    input logic clk,
    input logic rst_n,
    input logic request_switch,
    input logic cpll_freq_new,
    input logic ref_change,
    input logic ref_reset,
    input logic cfg_ack
);

  c_switch_word :
  cover property (@(posedge clk) disable iff (!rst_n) request_switch && cpll_freq_new);

  c_switch_no_words :
  cover property (@(posedge clk) disable iff (!rst_n) request_switch && !cpll_freq_new);

  c_switch_commit :
  cover property (@(posedge clk) disable iff (!rst_n) request_switch && cfg_ack);

  c_switch_hold :
  cover property (@(posedge clk) disable iff (!rst_n) ref_reset && !ref_change);

endmodule

// channel resets of one receive channel
module rbx_rx_hold_chk (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic tc_tvalid,
    input logic tc_tready
);

  logic hold_q = 1'b0;
  always @(posedge clk) hold_q <= hold;

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold && !hold_q);

  c_hold_offered :
  cover property (@(posedge clk) disable iff (!rst_n) hold && !hold_q && tc_tvalid && !tc_tready);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) !hold && hold_q);

endmodule

bind rbx_refsel rbx_refsel_chk u_refsel_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg_load  (cfg_load),
    .cfg_reload(cfg_reload),
    .src_mode  (ref_src_mode),
    .mode      (ref_mode),
    .lock0     (lock0),
    .lock1     (lock1),
    .ref_sel   (ref_sel),
    .ref_change(ref_change)
);

bind rbx_xnco rbx_xnco_switch_chk u_xnco_switch_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .request_switch(xnco_request_switch),
    .cpll_freq_new (cpll_freq_new),
    .ref_change    (ref_change),
    .ref_reset     (ref_reset),
    .cfg_ack       (cfg_ack)
);

bind rbx_rx rbx_rx_hold_chk u_rx_hold_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .hold     (hold),
    .tc_tvalid(tc_tvalid),
    .tc_tready(tc_tready)
);
