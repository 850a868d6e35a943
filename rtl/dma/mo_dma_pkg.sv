// Records passed between the parts of the scatter-gather DMA.
package mo_dma_pkg;

  import mo_pkg::*;

  // LIST CACHE
  localparam int unsigned GroupEntries = 4;  // entries per list read
  localparam int unsigned CacheGroups = 2;  // groups cached per tag
  localparam int unsigned CacheSlots = GroupEntries * CacheGroups;
  localparam int unsigned SlotIdxWidth = $clog2(CacheSlots);
  localparam int unsigned ListIdxWidth = 17;  // list position, counted from the first 64-byte line
  localparam int unsigned EntryWidth = AddrWidth + LenWidth;

  // AXI IDS
  localparam int unsigned NumAxiIds = 2 ** AxiIdWidth;
  localparam int unsigned MetaReadIds = 6;  // descriptor and list reads
  localparam int unsigned DataReadIds = NumAxiIds - MetaReadIds;
  localparam int unsigned DataWriteIds = NumAxiIds - 1;
  localparam logic [AxiIdWidth-1:0] CplWriteId = AxiIdWidth'(NumAxiIds - 1);

  // BURSTS
  localparam int unsigned ChunkLenWidth = 9;  // 1 to 256 bytes
  localparam int unsigned BurstBeats = AxiMaxBurstBytes / AxiStrbWidth;
  localparam int unsigned BeatIdxWidth = $clog2(BurstBeats);
  localparam int unsigned LaneWidth = $clog2(AxiStrbWidth);

  // READ BUFFER
  localparam int unsigned ReadBufRows = 256;
  localparam int unsigned ReadRowWidth = $clog2(ReadBufRows);

  typedef logic [ChunkLenWidth-1:0] chunk_len_t;
  typedef logic [ListIdxWidth-1:0] list_idx_t;
  typedef logic [ReadRowWidth-1:0] read_row_t;
  typedef logic [BeatIdxWidth-1:0] beat_idx_t;

  // Cached scatter entry
  typedef struct packed {
    len_t  len;
    addr_t addr;
  } entry_t;

  // Piece of a transfer inside one entry and one 256-byte line
  typedef struct packed {
    tag_t       tag;
    addr_t      addr;
    chunk_len_t len;
    logic       drop;   // no memory access, bytes dropped or returned as zeros
    logic       first;  // first chunk of its request
    logic       last;   // last chunk of its request
  } chunk_t;

  // Cursor request
  typedef struct packed {
    tag_t tag;
    len_t length;
    logic resp;    // response buffer instead of the scatter list
  } cursor_req_t;

  // List group read
  typedef struct packed {
    tag_t       tag;
    logic       group;
    logic [1:0] first_slot;  // slot of the first beat inside the group
    logic [2:0] beats;       // 1 to 4
    logic       first;       // group with the first entries of the list
    addr_t      addr;
  } list_rd_t;

  // One list beat landing in the cache
  typedef struct packed {
    tag_t                    tag;
    logic [SlotIdxWidth-1:0] slot;
    logic                    err;
    entry_t                  entry;
  } list_beat_t;

  // List group read finished
  typedef struct packed {
    tag_t tag;
    logic group;
    logic first;
    logic err;
  } list_done_t;

  // Data read burst
  typedef struct packed {
    addr_t     addr;
    beat_idx_t len;    // beats minus one
    read_row_t base;   // first read buffer row
    logic      first;  // first read of a Data Out request
  } data_rd_t;

  typedef struct packed {
    read_row_t               row;
    logic [AxiDataWidth-1:0] data;
    logic                    err;
  } data_beat_t;

  // Data write burst
  typedef struct packed {
    tag_t      tag;
    addr_t     addr;
    beat_idx_t len;   // beats minus one
  } data_wr_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
  } wr_beat_t;

  // Error report inside the DMA
  typedef struct packed {
    tag_t        tag;
    err_code_e   code;
    logic [15:0] info;
  } dma_err_t;

endpackage
