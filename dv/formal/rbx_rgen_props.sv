// Chip regeneration properties: in code lock the chip count steps exactly once for each overflow
// of the code NCO, LAT clocks later, the output holds the chip of LAT clocks before outside an
// edge window, stays within full scale inside one, and the gate follows code lock outside windows
//
// A chip end is counted from the NCO's own arithmetic, the carry out of phase plus frequency word,
// and not from the chip-end strobe. Summed over any run of locked clocks, the regenerated count
// grows by exactly the number of NCO overflows LAT clocks earlier, so no chip is gained or lost.
// Sample n lies in an edge window if a chip changes at an enabled chip end in clocks n - LEN/2 + 1
// to n + LEN/2.
module rbx_rgen_props #(
    parameter integer LAT  = 14,
    parameter integer FULL = 2047,
    parameter integer LEN  = 12
) (
    input logic        clk,
    input logic        rst_n,
    input logic [39:0] rdll_code_phase,
    input logic [39:0] rdll_code_freq,
    input logic        rdll_chip,
    input logic        rdll_chip_end,
    input logic        rdll_code_lock,
    input logic        rgen_enabled,
    input logic [11:0] rng_data,
    input logic        rng_enable,
    input logic [47:0] rgen_chip_count
);

  // The properties wait for the first reset, because a random start state has no defined past.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen <= 1'b1;
    else reset_seen <= reset_seen;
  end

  // NCO overflows, chips, chip ends, lock and enable of the last clocks, newest first
  localparam integer DEPTH = LAT + LEN / 2;
  logic [   40:0] phase_sum;
  logic [DEPTH:0] wrap_history;
  logic [DEPTH:0] chip_history;
  logic [DEPTH:0] end_history;
  logic [DEPTH:0] gate_history;
  logic [DEPTH:0] enabled_history;
  logic           enabled_last;
  logic           enable_last;
  logic [   47:0] count_last;

  assign phase_sum = {1'b0, rdll_code_phase} + {1'b0, rdll_code_freq};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrap_history    <= '0;
      chip_history    <= '0;
      end_history     <= '0;
      gate_history    <= '0;
      enabled_history <= '0;
      enabled_last    <= 1'b0;
      enable_last     <= 1'b0;
      count_last      <= '0;
    end else begin
      wrap_history    <= {wrap_history[DEPTH-1:0], phase_sum[40]};
      chip_history    <= {chip_history[DEPTH-1:0], rdll_chip};
      end_history     <= {end_history[DEPTH-1:0], rdll_chip_end};
      gate_history    <= {gate_history[DEPTH-1:0], rdll_code_lock & rgen_enabled};
      enabled_history <= {enabled_history[DEPTH-1:0], rgen_enabled};
      enabled_last    <= rgen_enabled;
      enable_last     <= rng_enable;
      count_last      <= rgen_chip_count;
    end
  end

  // sample n was taken LAT clocks ago, at index LAT - 1 of the histories
  logic window;
  always @(*) begin
    window = 1'b0;
    for (int j = LAT - 1 - LEN / 2; j < LAT - 1 + LEN / 2; j++)
    window = window | (end_history[j] & enabled_history[j] & (chip_history[j] != chip_history[j+1]));
  end

  wire chip_then = chip_history[LAT-1];
  wire gate_then = gate_history[LAT-1];
  wire [11:0] level_then = chip_then ? 12'(FULL) : 12'(-FULL);

  logic count_ok;
  logic level_ok;
  logic bound_ok;
  logic gate_ok;
  logic mute_ok;

  assign count_ok = !(enabled_last && gate_history[LAT] && gate_history[LAT-1]) ||
      (rgen_chip_count == count_last + {47'd0, wrap_history[LAT]});
  assign level_ok = !(rng_enable && !window) || (rng_data == level_then);
  assign bound_ok = ($signed(rng_data) <= FULL) && ($signed(rng_data) >= -FULL);
  assign gate_ok = rng_enable == (window ? enable_last : gate_then);
  assign mute_ok = rng_enable || (rng_data == 12'd0);

`ifdef FORMAL
  always @(*) begin
    if (rst_n && reset_seen) begin
      assert (count_ok);
      assert (level_ok);
      assert (bound_ok);
      assert (gate_ok);
      assert (mute_ok);
    end
  end
`else
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) count_ok);
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) level_ok);
  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bound_ok);
  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gate_ok);
  a_mute :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mute_ok);
`endif

endmodule
