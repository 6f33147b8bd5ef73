// Internal definitions of ev_rdma
package ev_rdma_pkg;

  localparam int unsigned CmdSlots = 4;
  localparam int unsigned SlotWidth = $clog2(CmdSlots);
  localparam int unsigned PlanDepth = 4;
  localparam int unsigned RetDepth = 2;
  localparam int unsigned CountWidth = 8;

  // Destination of a read burst
  typedef enum logic [1:0] {
    DestDesc = 2'd0,
    DestPtr  = 2'd1,
    DestData = 2'd2
  } dest_e;

  // What the splitter does with one row plan
  typedef enum logic [1:0] {
    PlanNull = 2'd0,  // nothing, only carries the command's last flag
    PlanZero = 2'd1,  // zero-fill every column of the command
    PlanData = 2'd2,  // read the row, zero-fill columns past the shard
    PlanPtr  = 2'd3   // read the pointer list
  } plan_kind_e;

  // Fixed AR attributes: normal non-cacheable, non-secure data
  localparam logic [3:0] AxiCache = 4'b0010;
  localparam logic [2:0] AxiProt = 3'b010;

  // Field widths of the unit structs and of AXI
  localparam int unsigned LgColsWidth = 4;
  localparam int unsigned CmdTagWidth = 8;
  localparam int unsigned AxiLenWidth = 8;

  // Byte offset inside a beat, and the 2-byte units that the realigner rotates
  localparam int unsigned LineOffsetWidth = $clog2(ev_pkg::AxiBeatBytes);
  localparam int unsigned UnitBytes = 2;
  localparam int unsigned UnitOffsetWidth = $clog2(ev_pkg::AxiBeatBytes / UnitBytes);

  // Pointer-list entries: 64 bits, bit 0 marks an erased shard
  localparam int unsigned PtrBits = 64;
  localparam int unsigned PtrBytes = PtrBits / 8;
  localparam int unsigned PtrsPerBeat = ev_pkg::AxiBeatBytes / PtrBytes;
  localparam int unsigned PtrOffsetWidth = $clog2(PtrsPerBeat);
  localparam int unsigned ErasedBit = 0;

endpackage
