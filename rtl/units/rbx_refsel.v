// Reference selection between the two uplink channels
//
// Each clock one rule names the reference for the next clock. In a clock that takes the policy (a
// commit, or the reload after the core reset) a fixed policy names its channel and the automatic
// policy names the one channel in lock, or the preferred channel if both or neither are. In every
// other clock the automatic policy moves away from an unlocked reference to a locked channel and
// never back by itself, and a fixed policy stays.
module rbx_refsel #(
    parameter integer NCFG  = 1,
    parameter integer NSTAT = 2
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [ 32*NCFG-1:0] cfg_shadow,
    input  wire [ 32*NCFG-1:0] cfg_committed,
    input  wire                cfg_reload,
    input  wire                cfg_pending,
    output wire                cfg_ack,
    output wire [32*NSTAT-1:0] stat_data,
    input  wire                lock0,
    input  wire                lock1,
    output wire                ref_sel,
    output wire                ref_change,
    output wire                evt_change
);

  // verilator lint_off UNUSEDPARAM
  // the include file defines more names than this module uses
  `include "rbx_ref_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MODE_W = RBX_REF_POLICY_MODE_W;

  // policy, taken in the clock after the pending bit sets
  wire cfg_load;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of the policy word
  wire [32*NCFG-1:0] ref_cfg;
  wire [32*NCFG-1:0] ref_src = cfg_reload ? cfg_committed : cfg_shadow;
  // verilator lint_on UNUSEDSIGNAL

  rbx_cfg_active #(
      .NCFG     (NCFG),
      .CFG_RESET(RBX_REF_CFG_RESET)
  ) u_cfg (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_shadow   (cfg_shadow),
      .cfg_committed(cfg_committed),
      .cfg_reload   (cfg_reload),
      .cfg_pending  (cfg_pending),
      .boundary     (1'b1),
      .idle         (1'b0),
      .defer        (1'b0),
      .cfg_ack      (cfg_ack),
      .cfg_load     (cfg_load),
      .cfg_active   (ref_cfg)
  );

  wire [MODE_W-1:0] ref_mode = ref_cfg[32*RBX_REF_W_POLICY+RBX_REF_POLICY_MODE_LSB+:MODE_W];
  wire ref_pref = ref_cfg[32*RBX_REF_W_POLICY+RBX_REF_POLICY_PREF];
  wire [MODE_W-1:0] ref_src_mode = ref_src[32*RBX_REF_W_POLICY+RBX_REF_POLICY_MODE_LSB+:MODE_W];
  wire ref_src_pref = ref_src[32*RBX_REF_W_POLICY+RBX_REF_POLICY_PREF];

  // selection rule
  reg ref_sel_q;
  reg ref_next;

  wire ref_lock_active = ref_sel_q ? lock1 : lock0;
  wire ref_lock_other = ref_sel_q ? lock0 : lock1;

  always @(*) begin
    ref_next = ref_sel_q;
    if (cfg_load) begin
      if (ref_src_mode != RBX_REF_MODE_AUTO) begin
        ref_next = ref_src_mode[0];
      end else if (lock0 != lock1) begin
        ref_next = lock1;
      end else begin
        ref_next = ref_src_pref;
      end
    end else if (ref_mode == RBX_REF_MODE_AUTO && !ref_lock_active && ref_lock_other) begin
      ref_next = ~ref_sel_q;
    end
  end

  assign ref_change = ref_next != ref_sel_q;

  // reference, event and change count
  reg ref_evt_q;
  reg [31:0] ref_changes_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_sel_q     <= 1'b0;
      ref_evt_q     <= 1'b0;
      ref_changes_q <= 32'd0;
    end else begin
      ref_sel_q <= ref_next;
      ref_evt_q <= ref_change;
      if (ref_change) begin
        ref_changes_q <= ref_changes_q + 32'd1;
      end
    end
  end

  assign ref_sel    = ref_sel_q;
  assign evt_change = ref_evt_q;

  // status words
  reg [31:0] ref_stat_state;

  always @(*) begin
    ref_stat_state = 32'd0;
    ref_stat_state[RBX_REF_STATE_ACTIVE] = ref_sel_q;
    ref_stat_state[RBX_REF_STATE_LOCK0] = lock0;
    ref_stat_state[RBX_REF_STATE_LOCK1] = lock1;
    ref_stat_state[RBX_REF_STATE_MODE_LSB+:MODE_W] = ref_mode;
    ref_stat_state[RBX_REF_STATE_PREF] = ref_pref;
  end

  // verilator lint_off UNUSEDSIGNAL
  // only the low 32*NSTAT bits are status
  wire [32*RBX_REF_NSTAT-1:0] ref_stat_words;
  // verilator lint_on UNUSEDSIGNAL

  assign ref_stat_words[32*RBX_REF_S_STATE+:32] = ref_stat_state;
  assign ref_stat_words[32*RBX_REF_S_CHANGES+:32] = ref_changes_q;
  assign stat_data = ref_stat_words[32*NSTAT-1:0];

endmodule
