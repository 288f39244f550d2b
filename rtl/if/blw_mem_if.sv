// Word access to a SECDED RAM from the host port or the scrubber

interface blw_mem_if #(
    parameter int unsigned AddrW = blw_pkg::CoefAddrW,
    parameter int unsigned DataW = blw_pkg::CoefDataW
);
  import blw_pkg::*;

  logic             req;
  logic             gnt;
  logic             we;
  ram_id_e          ram;
  logic [AddrW-1:0] addr;
  logic [DataW-1:0] wdata;
  logic             rvalid;
  logic [DataW-1:0] rdata;
  logic             corrected;
  logic             uncorrectable;

  modport req_side(
      output req,
      input gnt,
      output we,
      output ram,
      output addr,
      output wdata,
      input rvalid,
      input rdata,
      input corrected,
      input uncorrectable
  );

  modport rsp_side(
      input req,
      output gnt,
      input we,
      input ram,
      input addr,
      input wdata,
      output rvalid,
      output rdata,
      output corrected,
      output uncorrectable
  );
endinterface
