// Internal types of the clear and resolve engine.
package cz_clear_pkg;
  import cz_pkg::*;

  localparam int unsigned TileCountWidth = TileIndexWidth + 1;  // up to 512 x 512 x 256
  localparam int unsigned LayerTilesWidth = 2 * (TileCoordWidth + 1);
  localparam int unsigned MulBWidth = TileCoordWidth + 1;  // tile rows up to 512, or layers
  localparam int unsigned EntriesPerBeat = AxiBeatBytes / MetaEntryBytes;
  localparam int unsigned BurstCountBits = 5;  // 1 .. 16 beats
  localparam int unsigned MaxBurstBeats = 16;

  // Write request with the recipe of its data beats
  typedef struct packed {
    mem_req_t req;
    logic [2*AxiDataWidth-1:0] data;  // even beats carry the low half, odd beats the high half
    logic [AxiStrbWidth-1:0] last_strb;  // byte mask of the final beat
  } wr_cmd_t;

  typedef struct packed {
    logic [2*AxiDataWidth-1:0] data;
    logic [BurstCountBits-1:0] beats;
    logic [AxiStrbWidth-1:0]   last_strb;
  } wr_job_t;

  // One tile for the tile worker: blocks to decode, blocks to rewrite RAW
  typedef struct packed {
    addr_t tile_addr;
    logic [MaxBlocks-1:0] blocks;
    logic [MaxBlocks-1:0][1:0] states;
    logic [MaxBlocks-1:0] write_raw;
    logic has_cleared;  // a CLEARED block counts at the clear value
  } tile_work_t;

  typedef struct packed {
    hiz_t zmin;
    hiz_t zmax;
    logic err;   // a read failed, the bounds cover the whole range
  } tile_bounds_t;

endpackage
