// tb_tcm_port_if: the ports of one TCM controller, as seen by the testbench.
//
// Driven by the agents: fetch and core requests. Monitored: the AXI-side port between the
// AXI slave and the TCM, the write snoop, the error events and init_done. The backdoor
// signals reach the SRAM models' mem arrays through the testbench top: bd_rdata[b] is row
// bd_row of bank b; a change of bd_wr_count writes bd_wdata into row bd_row of bank bd_bank.
interface tb_tcm_port_if (
  input logic clk_i,
  input logic rst_ni
);
  import ib_if_pkg::*;

  logic                init_done;
  // fetch port (ITCM)
  logic                fetch_valid;
  ib_fetch_req_t       fetch_req;
  logic                fetch_ready;
  logic                fetch_rsp_valid;
  ib_fetch_rsp_t       fetch_rsp;
  // core data port
  logic                core_valid;
  ib_tcm_req_t         core_req;
  logic                core_ready;
  logic                core_rsp_valid;
  ib_tcm_rsp_t         core_rsp;
  // AXI-side port (monitor only)
  logic                axi_valid;
  ib_tcm_wide_req_t    axi_req;
  logic                axi_ready;
  logic                axi_rsp_valid;
  ib_tcm_wide_rsp_t    axi_rsp;
  // write snoop and error events (monitor only)
  logic                snoop_valid;
  logic [31:0]         snoop_addr;
  ib_err_event_t [3:0] err_event;
  // error injection (driven by a test; none armed unless it sets armed)
  ib_err_inject_t      inject = '0;
  logic                inject_done;
  // backdoor into the SRAM models
  int unsigned         bd_bank;
  int unsigned         bd_row;
  logic [38:0]         bd_wdata;
  logic [38:0]         bd_rdata[8];
  int unsigned         bd_wr_count;

endinterface
