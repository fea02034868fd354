package kb_gather_pkg;

  import kb_pkg::*;

  // deformable inputs are read in 16-byte pixels, so line addresses drop the low bits
  localparam int unsigned StrideW = LineStrideW;
  localparam int unsigned CoordW = PosW + 1;

  // miss slots and the line table, one pool for even rows and one for odd rows
  localparam int unsigned MissSlots = 32;
  localparam int unsigned SlotW = 5;
  localparam int unsigned LinePools = 2;
  localparam int unsigned PoolEntries = 32;
  localparam int unsigned EntryW = 5;
  localparam int unsigned LineTagW = 6;
  localparam int unsigned UserW = 6;
  localparam int unsigned LinePixels = 2;

  // offset buffer records
  localparam int unsigned OfsRecords = 128;
  localparam int unsigned OffsetW = 16;
  localparam int unsigned MaskW = 8;

  // per-COMPUTE fields of a deformable step, carried beside kb_step_t
  typedef struct packed {
    logic [1:0]            offset_groups_log2;
    logic [1:0]            ofs_group;
    logic                  o_done;
    logic [HalfWidthW-1:0] window_h;
    logic [HalfWidthW-1:0] window_w;
    logic [LineAddrW-1:0]  in_base;
    logic [StrideW-1:0]    in_row_stride;
    logic [StrideW-1:0]    in_group_stride;
  } kb_deform_step_t;

  // what the miss engine needs to name the two lines of a sample, beside kb_sample_t
  typedef struct packed {
    logic signed [CoordW-1:0] y0;
    logic signed [CoordW-1:0] x0;
    logic [GroupW-1:0]        group;
    logic [3:0]               in_image;
    logic [LineAddrW-1:0]     in_base;
    logic [StrideW-1:0]       row_stride;
    logic [StrideW-1:0]       group_stride;
  } kb_gather_line_t;

  // line table key: address of the first pixel read and which of pixels x0 and x0 + 1 are
  // inside the image
  typedef struct packed {
    logic [LineAddrW-1:0]  addr;
    logic [LinePixels-1:0] extent;
  } kb_line_key_t;

  // one miss slot
  typedef struct packed {
    logic [LinePools-1:0]             need;
    logic [LinePools-1:0][EntryW-1:0] entry;
    logic                             y0_odd;
  } kb_miss_slot_t;

endpackage
