`timescale 1ps / 1ps

module rsd_apb_master #(
    parameter integer ADDR_W  = 12,
    parameter integer DATA_W  = 32,
    parameter integer TIMEOUT = 64   // clocks of wait states before an access is failed
) (
    input wire clk,
    input wire rst_n,
    output logic s_apb_psel,
    output logic s_apb_penable,
    output logic s_apb_pwrite,
    output logic [ADDR_W-1:0] s_apb_paddr,
    output logic [DATA_W-1:0] s_apb_pwdata,
    output logic [DATA_W/8-1:0] s_apb_pstrb,
    output logic [2:0] s_apb_pprot,
    input wire [DATA_W-1:0] s_apb_prdata,
    input wire s_apb_pready,
    input wire s_apb_pslverr
);

  bit busy = 0;

  // PSEL comes from two counters, each written in one place. Verilator commits the nonblocking writes of the
  // inlined copies of access in source order and not in the order they ran, so a clear by one transfer and a
  // set by the next at the same edge could leave PSEL low and drop the second transfer.
  int unsigned started = 0;
  int unsigned ended = 0;

  assign s_apb_psel = started != ended;

  initial begin
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
  end

  // Accesses from several processes are served one after another.
  task automatic access (input bit write, input logic [ADDR_W-1:0] addr,
                         input logic [DATA_W-1:0] wdata, input logic [DATA_W/8-1:0] strb,
                         output logic [DATA_W-1:0] rdata, output bit slverr);
    int waited = 0;
    while (busy) @(posedge clk);
    busy = 1;
    if (!rst_n) rsd_tb_pkg::fail("apb", $sformatf("access to 0x%0h started in reset", addr));

    // SETUP
    started <= started + 1;
    s_apb_pwrite <= write;
    s_apb_paddr <= addr;
    s_apb_pwdata <= write ? wdata : '0;
    s_apb_pstrb <= write ? strb : '0;
    s_apb_pprot <= '0;
    @(posedge clk);

    // ACCESS
    // PREADY, PRDATA and PSLVERR are sampled in the middle of the access clock, so the values are the
    // ones the slave presents at the completing edge and not the ones it moves to after that edge.
    s_apb_penable <= 1;
    @(negedge clk);
    while (!s_apb_pready && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!s_apb_pready)
      rsd_tb_pkg::fail("apb", $sformatf("no PREADY within %0d clocks at 0x%0h", TIMEOUT, addr));
    if (!(s_apb_psel && s_apb_penable && s_apb_pwrite == write && s_apb_paddr == addr))
      rsd_tb_pkg::fail("apb", $sformatf("access to 0x%0h completed without being on the bus", addr));
    rdata  = s_apb_prdata;
    slverr = s_apb_pready && s_apb_pslverr;
    if (!write && $isunknown(rdata) && !slverr)
      rsd_tb_pkg::fail("apb", $sformatf("unknown PRDATA at 0x%0h", addr));
    @(posedge clk);

    ended <= ended + 1;
    s_apb_penable <= 0;
    busy = 0;
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                           input logic [DATA_W/8-1:0] pstrb, output bit slverr);
    logic [DATA_W-1:0] unused;
    access (1, addr, data, pstrb, unused, slverr);
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                          output bit slverr);
    access (0, addr, '0, '0, data, slverr);
  endtask

endmodule
