package kb_dma_pkg;

  import kb_pkg::*;

  // walker and context widths
  localparam int unsigned IdxW = 16;
  localparam int unsigned MapIdxW = 11;
  localparam int unsigned SizeW = 5;
  localparam int unsigned RunBytesW = 21;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageW = 12;
  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned BeatW = $clog2(BeatBytes);
  localparam int unsigned IdW = AxiIdW;
  localparam int unsigned ReadIds = AxiReadIds;

  // read IDs held by descriptor and load bursts at most, the rest stay free for line reads
  localparam int unsigned BulkIdsMax = 12;

  // loads accepted per class and not yet reported done
  localparam int unsigned LoadSlots = 4;
  localparam int unsigned LoadSlotW = 2;

  // buffers for elements split over two bursts, per load class
  localparam int unsigned SplitSlots = 2;
  localparam int unsigned SplitSlotW = 1;
  localparam int unsigned SplitSlotsAll = SplitSlots * LoadClasses;
  localparam int unsigned SplitIdxW = 3;

  localparam int unsigned LoadCountW = 5;
  localparam int unsigned WriteBurstsMax = 32;

  typedef enum logic [1:0] {
    KindDesc = 2'd0,
    KindLine = 2'd1,
    KindLoad = 2'd2
  } kb_dma_kind_e;

  // one contiguous byte run of a box, elements packed back to back
  typedef struct packed {
    logic [AxiAddrW-1:0]  addr;
    logic [RunBytesW-1:0] bytes;
    logic [RunBytesW-1:0] last_start;
    logic [SizeW-1:0]     elem_size;
    logic [SizeW-1:0]     last_size;
    logic [IdxW-1:0]      i0;
    logic [IdxW-1:0]      i0_last;
    logic [IdxW-1:0]      count;
    logic [MapIdxW-1:0]   i1;
    logic [MapIdxW-1:0]   i2;
    logic [MapIdxW-1:0]   i3;
    logic                 box_last;
    logic                 empty;
    logic [LoadSlotW-1:0] tag;
  } kb_dma_run_t;

  // one AXI burst of a box and the elements it touches
  typedef struct packed {
    logic [AxiAddrW-1:0]   addr;
    logic [AxiLenW-1:0]    len;
    logic [IdxW-1:0]       i0;
    logic [IdxW-1:0]       i0_stop;
    logic [IdxW-1:0]       i0_last;
    logic [MapIdxW-1:0]    i1;
    logic [MapIdxW-1:0]    i2;
    logic [MapIdxW-1:0]    i3;
    logic [SizeW-1:0]      elem_size;
    logic [SizeW-1:0]      last_size;
    logic signed [BeatW:0] offset;
    logic                  tail;
    logic [SplitSlotW-1:0] tail_slot;
    logic                  head;
    logic [SplitSlotW-1:0] head_slot;
    logic                  run_first;
    logic [IdxW-1:0]       run_count;
    logic                  box_last;
    logic                  empty;
    logic [LoadSlotW-1:0]  tag;
  } kb_dma_burst_t;

  // load burst as offered to the read arbiter
  typedef struct packed {
    kb_dma_burst_t burst;
    logic          wide;
    logic          parity;
  } kb_dma_load_burst_t;

  // state of one read ID
  typedef struct packed {
    kb_dma_kind_e          kind;
    logic [1:0]            load_class;
    logic [LoadSlotW-1:0]  slot;
    logic                  wide;
    logic                  parity;
    logic [IdxW-1:0]       i0;
    logic [IdxW-1:0]       i0_stop;
    logic [IdxW-1:0]       i0_last;
    logic [MapIdxW-1:0]    i1;
    logic [MapIdxW-1:0]    i2;
    logic [MapIdxW-1:0]    i3;
    logic [SizeW-1:0]      elem_size;
    logic [SizeW-1:0]      last_size;
    logic [SizeW-1:0]      size;
    logic [SizeW-1:0]      size_next;
    logic                  stop;
    logic signed [BeatW:0] offset;
    logic                  tail;
    logic [SplitIdxW-1:0]  tail_slot;
    logic [SplitIdxW-1:0]  head_slot;
    logic                  done;
    logic [5:0]            tag;
    logic                  beat;
  } kb_dma_ctx_t;

  // read address queue entry
  typedef struct packed {
    logic [IdW-1:0]      id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
  } kb_dma_ar_t;

  // read beat as taken from the bus
  typedef struct packed {
    logic [IdW-1:0]      id;
    logic [AxiDataW-1:0] data;
    logic                last;
    logic                error;
  } kb_dma_beat_t;

  // one step of the read data path after the context lookup
  typedef struct packed {
    kb_dma_kind_e          kind;
    logic                  write;
    logic                  complete;
    logic [1:0]            load_class;
    logic [LoadSlotW-1:0]  slot;
    logic                  wide;
    logic [BeatW-1:0]      shift;
    logic [SizeW-1:0]      size;
    logic [2*AxiDataW-1:0] window;
    logic [MapIdxW-1:0]    i0;
    logic [MapIdxW-1:0]    i1;
    logic [MapIdxW-1:0]    i2;
    logic [MapIdxW-1:0]    i3;
    logic [5:0]            tag;
    logic                  beat;
    logic                  last;
  } kb_dma_rd_op_t;

  // on-chip placement of a load, kept while its bursts are out
  typedef struct packed {
    kb_onchip_map_t map;
    logic [1:0]     group_dim;
  } kb_dma_slot_map_t;

  // write side queues
  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0]  len;
    logic                store_last;
    logic                empty;
  } kb_dma_aw_t;

  typedef struct packed {
    logic [BeatW-1:0] offset;
    logic [SizeW-1:0] elem_size;
    logic [SizeW-1:0] last_size;
    logic [IdxW-1:0]  last_index;
  } kb_dma_pack_run_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } kb_dma_wbeat_t;

  typedef struct packed {
    logic store_last;
    logic empty;
  } kb_dma_bresp_t;

  // Address plus stride as a carry-select sum of two halves. Synthesis builds each half as a
  // ripple chain, and one 40-bit chain behind the step select does not fit the cycle.
  function automatic logic [AxiAddrW-1:0] kb_dma_add_stride(input logic [AxiAddrW-1:0] addr,
                                                            input logic [31:0] stride);
    localparam int unsigned LowW = AxiAddrW / 2;
    logic [LowW:0] low;
    logic [AxiAddrW-LowW-1:0] high_carry;
    logic [AxiAddrW-LowW-1:0] high_plain;
    low = {1'b0, addr[LowW-1:0]} + {1'b0, stride[LowW-1:0]};
    high_plain = addr[AxiAddrW-1:LowW] + (AxiAddrW - LowW)'(stride[31:LowW]);
    high_carry = addr[AxiAddrW-1:LowW] + (AxiAddrW - LowW)'(stride[31:LowW]) + 1'b1;
    return {low[LowW] ? high_carry : high_plain, low[LowW-1:0]};
  endfunction

  // element sizes outside 1..16 are taken as 16
  function automatic logic [SizeW-1:0] kb_dma_size(input logic [4:0] bytes);
    return (bytes == '0 || bytes > SizeW'(BeatBytes)) ? SizeW'(BeatBytes) : bytes;
  endfunction

endpackage
