// APB4 completer bundle between the top ports and the register file.
interface atl_apb_if;
  import atl_pkg::*;

  logic [ApbAddrWidth-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbDataWidth-1:0] pwdata;
  logic [ApbDataWidth/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;

  modport requester(
      output paddr, psel, penable, pwrite, pwdata, pstrb, pprot,
      input prdata, pready, pslverr
  );

  modport completer(
      input paddr, psel, penable, pwrite, pwdata, pstrb, pprot,
      output prdata, pready, pslverr
  );
endinterface
