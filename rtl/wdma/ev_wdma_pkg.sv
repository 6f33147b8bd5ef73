// Internal definitions of ev_wdma
package ev_wdma_pkg;

  localparam int unsigned CmdSlots = 4;
  localparam int unsigned SlotWidth = $clog2(CmdSlots);
  localparam int unsigned TagDepth = 5;
  localparam int unsigned RspDepth = 2;
  localparam int unsigned BurstDepth = 2;
  localparam int unsigned WDepth = 4;
  localparam int unsigned CountWidth = 7;

  // Where a row beat goes and whether a stop can cancel it
  typedef enum logic [1:0] {
    ItemShard  = 2'd0,
    ItemStatus = 2'd1,
    ItemRecord = 2'd2
  } item_kind_e;

  // Fixed AW attributes: a B response means the write has landed
  localparam logic [3:0] AxiCache = 4'b0010;
  localparam logic [2:0] AxiProt = 3'b010;

  localparam int unsigned RecordBytes = 16;

  // Field widths of the unit structs and of AXI
  localparam int unsigned LgColsWidth = 4;
  localparam int unsigned AxiLenWidth = 8;

  // Bytes of a beat still inside the target, 0 to 64
  localparam int unsigned LimitWidth = $clog2(ev_pkg::AxiBeatBytes) + 1;
  localparam int unsigned LeftWidth = ev_pkg::ShardBytesWidth + 2;

  // Bytes left before a limit, clamped to one beat
  function automatic logic [LimitWidth-1:0] clamp_beat(logic [LeftWidth-1:0] left);
    if (left[LeftWidth-1]) return '0;
    if (left > LeftWidth'(ev_pkg::AxiBeatBytes)) return LimitWidth'(ev_pkg::AxiBeatBytes);
    return LimitWidth'(left);
  endfunction

endpackage
