// xnco_status: the turnaround STATE word read at every offset from the carrier word, with a word
// every 64 clocks and no commit (0.27e6 clocks)

localparam real XS_OFFSET_HZ = 150.0e3;
localparam int XS_WORD_CLOCKS = 64;
localparam int XS_SHOW_MAX = 12;

// Clocks of the active reference's words, switch clocks and STATE reads, as seen between edges
longint xs_words[$];
longint xs_switches[$];
longint xs_read_clock[$];
logic [31:0] xs_read_data[$];
bit xs_watch = 1'b0;

always @(negedge clk) begin
  if (xs_watch) begin
    if (u_dut.cpll_freq_new === 1'b1) xs_words.push_back(longint'(cycle));
    if (psel === 1'b1 && penable === 1'b1 && pwrite === 1'b0 && paddr == u_ref.stat_addr(
            RBX_BLK_XNCO, RBX_XNCO_S_STATE
        )) begin
      xs_read_clock.push_back(longint'(cycle));
      xs_read_data.push_back(prdata);
    end
  end
end

task automatic xs_watch_start();
  xs_words.delete();
  xs_switches.delete();
  xs_read_clock.delete();
  xs_read_data.delete();
  xs_watch = 1'b1;
endtask

task automatic xs_read_state(input int count);
  logic [31:0] data;
  bit err;
  for (int n = 0; n < count; n++) begin
    u_apb.read(u_ref.stat_addr(RBX_BLK_XNCO, RBX_XNCO_S_STATE), data, err);
    if (err) fail("PSLVERR on a read of the turnaround STATE");
  end
endtask

// clocks since the last word or switch before a clock, -1 before the first
function automatic longint xs_since(input longint t, input longint events[$]);
  longint last;
  last = -1;
  foreach (events[i]) if (events[i] <= t && events[i] > last) last = events[i];
  return (last < 0) ? -1 : t - last;
endfunction

function automatic string xs_bits(input logic [31:0] state);
  return $sformatf(
      "BUSY %0d READY %0d EXACT %0d",
      state[RBX_XNCO_STATE_BUSY],
      state[RBX_XNCO_STATE_READY],
      state[RBX_XNCO_STATE_EXACT]
  );
endfunction

// Every read against the model. Mismatches are shown up to XS_SHOW_MAX and all counted.
task automatic xs_check_reads(input string what, output int checked);
  int wrong;
  checked = 0;
  wrong   = 0;
  foreach (xs_read_clock[i]) begin
    bit known;
    bit busy;
    bit ready;
    bit ready_known;
    bit exact;
    logic [31:0] d;
    bit ok;
    string either;
    string seen;
    longint after_word;
    longint after_switch;
    u_ref.xnco_status_expect(xs_read_clock[i], xs_words, xs_switches, known, busy, ready,
                             ready_known, exact);
    if (!known) continue;
    d = xs_read_data[i];
    checked++;
    ok = d[RBX_XNCO_STATE_BUSY] == busy && d[RBX_XNCO_STATE_EXACT] == exact &&
        (!ready_known || d[RBX_XNCO_STATE_READY] == ready);
    if (!ok) begin
      wrong++;
      if (ready_known) either = "";
      else either = " or 1";
      after_word = xs_since(xs_read_clock[i], xs_words);
      after_switch = xs_since(xs_read_clock[i], xs_switches);
      seen = xs_bits(d);
      if (wrong <= XS_SHOW_MAX)
        $display(
            "%s: clock %0d, %0d after the word, %0d after the switch: %s, expected %0d %0d%s %0d",
            what,
            xs_read_clock[i],
            after_word,
            after_switch,
            seen,
            busy,
            ready,
            either,
            exact
        );
    end
  end
  check(wrong == 0, $sformatf(
        "%s: %0d of %0d STATE reads as the model expects", what, checked - wrong, checked));
endtask

// carrier loop at d = 3 in both sets, so that a word comes every 64 clocks also in lock
function automatic cpll_setup_t xs_cpll_setup();
  cpll_setup_t setup;
  setup = cpll_default(XS_OFFSET_HZ + 100.0);
  setup.track_bl_hz = 1000.0;
  setup.track_d = 3;
  return setup;
endfunction

task automatic test_xnco_status();
  longint unsigned clocks;
  bit seen[XS_WORD_CLOCKS];
  int checked;
  int missing;
  set_watchdog(1_000_000);
  start_up();
  uplink_carrier(0.5, XS_OFFSET_HZ, 0.0, 80.0);
  ddc_enable();
  cpll_write(xs_cpll_setup());
  xnco_write(1'b1, 1'b1, 240, 221, 0.0);
  commit((1 << RBX_GRP_DDC) | (1 << RBX_GRP_CPLL) | (1 << RBX_GRP_XNCO), 2000);
  wait_lock(900_000, clocks);
  $display("carrier lock after %0d clocks", clocks);
  wait_clocks(4 * XS_WORD_CLOCKS);

  // A read takes three clocks, which steps the offset through every value in three words.
  xs_watch_start();
  wait_clocks(XS_WORD_CLOCKS + 8);
  xs_read_state(8 * XS_WORD_CLOCKS);
  xs_watch = 1'b0;

  foreach (seen[k]) seen[k] = 1'b0;
  foreach (xs_read_clock[i]) begin
    longint k;
    k = xs_since(xs_read_clock[i], xs_words);
    if (k >= 0 && k < XS_WORD_CLOCKS) seen[k] = 1'b1;
  end
  missing = 0;
  foreach (seen[k]) if (!seen[k]) missing++;
  check(missing == 0, $sformatf(
        "STATE read at every offset from the word (%0d offsets missed)", missing));
  for (int i = 1; i < xs_words.size(); i++)
    check(xs_words[i] - xs_words[i-1] == XS_WORD_CLOCKS, $sformatf(
          "carrier words %0d clocks apart at clock %0d", xs_words[i] - xs_words[i-1], xs_words[i]));
  xs_check_reads("word every 64 clocks", checked);
  check(checked >= 8 * XS_WORD_CLOCKS - 4, $sformatf("%0d reads checked", checked));
endtask
