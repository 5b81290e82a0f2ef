`timescale 1ps / 1ps

module tb_apbmaster;

  logic clk = 0;
  logic rst_n = 0;
  wire psel;
  wire penable;
  wire pwrite;
  wire [11:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  logic [31:0] prdata = '0;
  logic pready = 0;
  logic pslverr = 0;

  always #1250 clk = ~clk;

  rsd_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr)
  );

  // SLAVE
  // Offsets from 0x800 up are unmapped, and bit 4 of the offset adds two wait states.
  logic [31:0] registers[256];
  int waits = 0;
  int protocol_errors = 0;
  bit in_access = 0;
  logic [11:0] held_addr;
  logic held_write;

  always @(posedge clk) begin
    pready  <= 0;
    pslverr <= 0;
    if (penable && !psel) protocol_errors++;
    if (psel && !penable) begin
      if (in_access) protocol_errors++;
      in_access = 1;
      held_addr = paddr;
      held_write = pwrite;
      waits = paddr[4] ? 2 : 0;
    end else if (psel && penable) begin
      if (!in_access || paddr != held_addr || pwrite != held_write) protocol_errors++;
      if (pready) begin
        in_access = 0;
      end else if (waits != 0) begin
        waits--;
      end else begin
        pready  <= 1;
        pslverr <= paddr >= 12'h800;
        if (paddr < 12'h800) begin
          if (pwrite) begin
            for (int b = 0; b < 4; b++)
            if (pstrb[b]) registers[paddr[9:2]][b*8+:8] <= pwdata[b*8+:8];
          end else begin
            prdata <= registers[paddr[9:2]];
          end
        end
      end
    end
  end

  int passes = 0;
  int failures = 0;

  function automatic void report(string name, bit ok, string reason);
    if (ok) begin
      passes++;
      $display("PASS %s", name);
    end else begin
      failures++;
      $display("FAIL %s: %s", name, reason);
    end
  endfunction

  initial begin
    logic [31:0] data;
    bit slverr;
    foreach (registers[i]) registers[i] = '0;
    repeat (2) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);

    u_apb.apb_write(12'h004, 32'h1234_5678, 4'hf, slverr);
    report("write completes without error", !slverr, "PSLVERR");
    u_apb.apb_read(12'h004, data, slverr);
    report("read returns the written word", data == 32'h1234_5678 && !slverr, $sformatf(
           "read 0x%08h", data));

    u_apb.apb_write(12'h004, 32'haabb_ccdd, 4'b0101, slverr);
    u_apb.apb_read(12'h004, data, slverr);
    report("strobes select the written bytes", data == 32'h12bb_56dd, $sformatf("read 0x%08h", data
           ));

    u_apb.apb_write(12'h014, 32'hcafe_f00d, 4'hf, slverr);
    u_apb.apb_read(12'h014, data, slverr);
    report("wait states are honoured", data == 32'hcafe_f00d && !slverr, $sformatf(
           "read 0x%08h", data));

    u_apb.apb_read(12'h900, data, slverr);
    report("PSLVERR is returned on a read", slverr, "no error");
    u_apb.apb_write(12'h900, 32'h1, 4'hf, slverr);
    report("PSLVERR is returned on a write", slverr, "no error");

    fork
      u_apb.apb_write(12'h020, 32'h1111_1111, 4'hf, slverr);
      u_apb.apb_write(12'h024, 32'h2222_2222, 4'hf, slverr);
    join
    u_apb.apb_read(12'h020, data, slverr);
    report("concurrent callers are served in turn (first)", data == 32'h1111_1111, $sformatf(
           "read 0x%08h", data));
    u_apb.apb_read(12'h024, data, slverr);
    report("concurrent callers are served in turn (second)", data == 32'h2222_2222, $sformatf(
           "read 0x%08h", data));

    report("APB protocol kept", protocol_errors == 0, $sformatf(
           "%0d protocol errors", protocol_errors));
    report("no model errors", rsd_tb_pkg::error_count == 0, $sformatf(
           "%0d errors", rsd_tb_pkg::error_count));
    $display("apbmaster: %0d passed, %0d failed", passes, failures);
    if (failures != 0) $fatal(1, "apbmaster unit test failed");
    $finish;
  end

endmodule
