// APB4 master bus-functional model
`timescale 1ns / 100fs

module rbx_apb_bfm #(
    parameter int ADDR_W   = 12,
    parameter int DATA_W   = 32,
    parameter int MAX_WAIT = 64
) (
    input  logic                clk,
    output logic [  ADDR_W-1:0] paddr,
    output logic                psel,
    output logic                penable,
    output logic                pwrite,
    output logic [  DATA_W-1:0] pwdata,
    output logic [DATA_W/8-1:0] pstrb,
    output logic [         2:0] pprot,
    input  logic [  DATA_W-1:0] prdata,
    input  logic                pready,
    input  logic                pslverr
);

  int unsigned transfer_count = 0;
  int unsigned protocol_errors = 0;
  int last_wait_states = 0;
  bit verbose = 1'b0;

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // One process runs every transfer, so callers only post a request. Its
  // outputs change on the rising edge and the slave's answer is sampled on
  // the falling edge before the completing edge, so neither side races. A
  // chained request adds a read whose setup phase follows the first access
  // phase directly. A burst is a list of writes, each setup phase following
  // the access phase before it or the idle clocks asked for.
  bit req_pending = 1'b0;
  bit req_write;
  bit req_chain = 1'b0;
  logic [ADDR_W-1:0] req_addr;
  logic [ADDR_W-1:0] req_chain_addr;
  logic [DATA_W-1:0] req_wdata;
  logic [DATA_W/8-1:0] req_strb;
  logic [DATA_W-1:0] rsp_rdata;
  bit rsp_err;
  logic [DATA_W-1:0] rsp_chain_rdata;
  bit rsp_chain_err;
  bit req_burst = 1'b0;
  logic [ADDR_W-1:0] burst_addr[$];
  logic [DATA_W-1:0] burst_data[$];
  int burst_idle[$];
  bit burst_err[$];

  initial begin
    forever begin
      wait (req_pending);
      @(posedge clk);
      for (int leg = 0; leg < (req_burst ? burst_addr.size() : 2); leg++) begin
        bit leg_write;
        logic [ADDR_W-1:0] leg_addr;
        logic [DATA_W-1:0] leg_data;
        int waits;
        if (leg == 1 && !req_chain && !req_burst) break;
        leg_write = (leg == 0 || req_burst) ? req_write : 1'b0;
        leg_addr  = req_burst ? burst_addr[leg] : (leg == 0) ? req_addr : req_chain_addr;
        leg_data  = req_burst ? burst_data[leg] : req_wdata;
        if (req_burst && leg > 0 && burst_idle[leg] > 0) begin
          psel    <= 1'b0;
          penable <= 1'b0;
          repeat (burst_idle[leg]) @(posedge clk);
        end
        paddr   <= leg_addr;
        pwrite  <= leg_write;
        pwdata  <= leg_write ? leg_data : '0;
        pstrb   <= leg_write ? req_strb : '0;
        pprot   <= 3'b000;
        psel    <= 1'b1;
        penable <= 1'b0;
        @(posedge clk);
        penable <= 1'b1;
        waits = 0;
        forever begin
          @(negedge clk);
          if ($isunknown(pready)) begin
            protocol_errors++;
            $error("apb: pready unknown at 0x%03h", leg_addr);
            break;
          end
          if (pready) break;
          waits++;
          if (waits > MAX_WAIT) begin
            protocol_errors++;
            $error("apb: no pready after %0d wait states at 0x%03h", waits, leg_addr);
            break;
          end
        end
        if ($isunknown(pslverr)) begin
          protocol_errors++;
          $error("apb: pslverr unknown at 0x%03h", leg_addr);
        end
        if (!leg_write && !pslverr && $isunknown(prdata)) begin
          protocol_errors++;
          $error("apb: prdata unknown at 0x%03h", leg_addr);
        end
        if (req_burst) begin
          burst_err.push_back(pslverr === 1'b1);
        end else if (leg == 0) begin
          rsp_rdata = leg_write ? '0 : prdata;
          rsp_err   = (pslverr === 1'b1);
        end else begin
          rsp_chain_rdata = prdata;
          rsp_chain_err   = (pslverr === 1'b1);
        end
        last_wait_states = waits;
        if (verbose)
          $display(
              "apb: %s 0x%03h data 0x%08h err %0d waits %0d",
              leg_write ? "wr" : "rd",
              leg_addr,
              leg_write ? leg_data : prdata,
              pslverr,
              waits
          );
        @(posedge clk);
        transfer_count++;
      end
      psel    <= 1'b0;
      penable <= 1'b0;
      req_pending = 1'b0;
    end
  end

  task automatic transfer(input bit write, input logic [ADDR_W-1:0] addr,
                          input logic [DATA_W-1:0] wdata, input logic [DATA_W/8-1:0] strb,
                          output logic [DATA_W-1:0] rdata, output bit err);
    wait (!req_pending);
    req_chain = 1'b0;
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    req_strb = strb;
    req_pending = 1'b1;
    wait (!req_pending);
    rdata = rsp_rdata;
    err   = rsp_err;
  endtask

  // write, then a read in the very next clock
  task automatic write_then_read(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                                 input logic [ADDR_W-1:0] read_addr, output bit err,
                                 output logic [DATA_W-1:0] read_data, output bit read_err);
    wait (!req_pending);
    req_chain = 1'b1;
    req_write = 1'b1;
    req_addr = addr;
    req_chain_addr = read_addr;
    req_wdata = data;
    req_strb = '1;
    req_pending = 1'b1;
    wait (!req_pending);
    err = rsp_err;
    read_data = rsp_chain_rdata;
    read_err = rsp_chain_err;
  endtask

  // two reads, the second access phase two clocks after the first
  task automatic read_pair(input logic [ADDR_W-1:0] addr, input logic [ADDR_W-1:0] next_addr,
                           output logic [DATA_W-1:0] data, output bit err,
                           output logic [DATA_W-1:0] next_data, output bit next_err);
    wait (!req_pending);
    req_chain = 1'b1;
    req_write = 1'b0;
    req_addr = addr;
    req_chain_addr = next_addr;
    req_wdata = '0;
    req_strb = '0;
    req_pending = 1'b1;
    wait (!req_pending);
    data = rsp_rdata;
    err = rsp_err;
    next_data = rsp_chain_rdata;
    next_err = rsp_chain_err;
  endtask

  // Writes back to back, with idle[k] clocks before write k. err is set if any was refused.
  task automatic write_burst(input logic [ADDR_W-1:0] addr[$], input logic [DATA_W-1:0] data[$],
                             input int idle[$], output bit err);
    wait (!req_pending);
    req_chain = 1'b0;
    req_burst = 1'b1;
    req_write = 1'b1;
    req_strb = '1;
    burst_addr = addr;
    burst_data = data;
    burst_idle = idle;
    burst_err.delete();
    req_pending = 1'b1;
    wait (!req_pending);
    req_burst = 1'b0;
    err = 1'b0;
    foreach (burst_err[k]) err |= burst_err[k];
  endtask

  task automatic write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       output bit err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, '1, unused, err);
  endtask

  task automatic write_strb(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [DATA_W/8-1:0] strb, output bit err);
    logic [DATA_W-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                      output bit err);
    transfer(1'b0, addr, '0, '0, data, err);
  endtask

endmodule
