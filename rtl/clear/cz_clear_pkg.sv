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
    logic [AxiDataWidth-1:0] data;  // every beat carries this pattern
    logic [AxiStrbWidth-1:0] last_strb;  // byte mask of the final beat
  } wr_cmd_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0]   data;
    logic [BurstCountBits-1:0] beats;
    logic [AxiStrbWidth-1:0]   last_strb;
  } wr_job_t;

endpackage
