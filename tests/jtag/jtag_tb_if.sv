// The JTAG header's pins as the testbench's debugger sees them.
interface jtag_tb_if;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_en;
endinterface
