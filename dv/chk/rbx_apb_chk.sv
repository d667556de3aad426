// APB4 protocol checker for the register file, bound to rbx_regs.
`timescale 1ns / 1ps
module rbx_apb_chk #(
    parameter int AW = 12,
    parameter int DW = 32
) (
    input logic            clk,
    input logic            apb_rst_n,
    input logic [  AW-1:0] paddr,
    input logic            psel,
    input logic            penable,
    input logic            pwrite,
    input logic [  DW-1:0] pwdata,
    input logic [DW/8-1:0] pstrb,
    input logic [  DW-1:0] prdata,
    input logic            pready,
    input logic            pslverr
);

  // Properties wait for the first reset, because a random start state has no defined past before it.
  logic chk_reset_seen;
  initial chk_reset_seen = 1'b0;
  always @(posedge clk or negedge apb_rst_n) if (!apb_rst_n) chk_reset_seen <= 1'b1;

  wire setup = psel & !penable;
  wire access = psel & penable;
  wire done = access & pready;

  // requester side
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) setup |=> access)
  else $error("APB: setup phase not followed by an access phase");

  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) penable |-> psel)
  else $error("APB: penable without psel");

  a_enable_after_setup :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) $rose(
      penable
  ) |-> $past(
      setup
  ))
  else $error("APB: access phase without a setup phase");

  a_stable_in_transfer :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) (psel && !done) ##1 psel |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && (!pwrite || ($stable(
      pwdata
  ) && $stable(
      pstrb
  ))))
  else $error("APB: address or control changed inside a transfer");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) done |=> !penable)
  else $error("APB: penable held after the transfer completed");

  a_request_known :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) !$isunknown(
      {psel, penable}
  ))
  else $error("APB: psel or penable unknown");

  a_address_known :
  assert property (@(posedge clk) disable iff (!apb_rst_n || !chk_reset_seen) psel |-> !$isunknown(
      {paddr, pwrite}
  ))
  else $error("APB: address or direction unknown during a transfer");

  // completer side
  // The reset is sampled with the request here, since disable iff would see it after the edge.
  a_zero_wait :
  assert property (@(posedge clk) access && apb_rst_n |-> pready)
  else $error("APB: wait state inserted");

  a_no_ready_in_reset :
  assert property (@(posedge clk) !apb_rst_n |-> !pready)
  else $error("APB: pready high while the register file is in reset");

  a_error_only_at_end :
  assert property (@(posedge clk) pslverr |-> done)
  else $error("APB: pslverr outside the last cycle of a transfer");

  a_error_data_zero :
  assert property (@(posedge clk) done && !pwrite && pslverr |-> prdata == '0)
  else $error("APB: read data not zero on an error");

  a_read_data_quiet :
  assert property (@(posedge clk) !(done && !pwrite && !pslverr) |-> prdata == '0)
  else $error("APB: read data not zero outside an accepted read");

  a_response_known :
  assert property (@(posedge clk) done |-> !$isunknown({pslverr, prdata}))
  else $error("APB: response unknown");

  a_ready_known :
  assert property (@(posedge clk) !$isunknown(pready))
  else $error("APB: pready unknown");

  // coverage
  c_read_ok :
  cover property (@(posedge clk) done && !pwrite && !pslverr);
  c_write_ok :
  cover property (@(posedge clk) done && pwrite && !pslverr);
  c_read_error :
  cover property (@(posedge clk) done && !pwrite && pslverr);
  c_write_error :
  cover property (@(posedge clk) done && pwrite && pslverr);
  c_back_to_back :
  cover property (@(posedge clk) done ##1 setup);

endmodule
