// elm_icache_pkg: data-row layout of the I-cache, shared by its F2 lookup stage (the parity
// check) and its line fill (the parity generation). Not used outside rtl/icache.
// A row is one fetch packet: FetchBytes of data, the predecode of its FetchParcels parcels
// and RowParGroups even-parity bits, each over 32 data bits and two parcels' predecode.
package elm_icache_pkg;

  import elm_pkg::*;

  localparam int unsigned RowDataW = FetchBytes * 8;
  localparam int unsigned PdcRowW = FetchParcels * $bits(elm_pdc_t);
  localparam int unsigned RowParGroups = 4;
  localparam int unsigned RowW = RowDataW + PdcRowW + RowParGroups;
  localparam int unsigned ParDataW = RowDataW / RowParGroups;  // data bits per parity group
  localparam int unsigned ParPdcW = PdcRowW / RowParGroups;  // predecode bits per group

  // Even parity of a row, one bit per group
  function automatic logic [RowParGroups-1:0] elm_ic_row_parity(logic [RowDataW-1:0] data,
                                                                logic [PdcRowW-1:0] pdc);
    logic [RowParGroups-1:0] par;
    for (int unsigned g = 0; g < RowParGroups; g++) begin
      par[g] = ^{data[ParDataW*g+:ParDataW], pdc[ParPdcW*g+:ParPdcW]};
    end
    return par;
  endfunction

endpackage
