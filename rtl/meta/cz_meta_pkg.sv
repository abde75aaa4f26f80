// Types shared by the metadata cache submodules.
package cz_meta_pkg;
  import cz_pkg::*;

  localparam int unsigned MetaWays = 4;
  localparam int unsigned MetaSets = 128;
  localparam int unsigned WayWidth = $clog2(MetaWays);
  localparam int unsigned SetWidth = $clog2(MetaSets);
  localparam int unsigned PosWidth = $clog2(MetaEntriesPerLine);
  localparam int unsigned LineWidth = TileIndexWidth - PosWidth;
  localparam int unsigned TagWidth = LineWidth - SetWidth;
  localparam int unsigned MissDepth = 8;
  localparam int unsigned MissIdWidth = $clog2(MissDepth);
  localparam int unsigned ResultDepth = 16;  // lookups between accept and result taken
  localparam int unsigned TagBufDepth = 2;  // slots ahead of the tag read
  localparam int unsigned NumPend = TagBufDepth + 2;  // updates held in the tag pipeline

  typedef logic [WayWidth-1:0] way_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [MissIdWidth-1:0] miss_id_t;
  typedef logic [MetaEntriesPerLine-1:0][63:0] line_data_t;

  // Lookup and update accepted in the same cycle, lookup first
  typedef struct packed {
    logic lk_valid;
    tile_ctx_t lk;
    hist_stamp_t lk_stamp;
    logic upd_valid;
    meta_upd_t upd;
  } meta_slot_t;

  // Where an operation finds its entry
  typedef struct packed {
    logic read;  // needs the data array
    set_t set;
    way_t way;
    pos_t pos;
    logic alloc;  // its line was allocated by this slot and must be installed first
    miss_id_t miss_id;
  } loc_t;

  typedef struct packed {
    logic lk_valid;
    tile_ctx_t lk;
    hist_stamp_t lk_stamp;
    loc_t lk_loc;
    logic upd_valid;
    meta_upd_t upd;
    loc_t upd_loc;
  } exec_slot_t;

  typedef struct packed {
    line_t line;
    set_t  set;
    way_t  way;
    logic  victim_valid;
    line_t victim_line;
  } miss_alloc_t;

  // Line leaving toward memory
  typedef struct packed {
    addr_t addr;
    line_data_t data;
    logic is_miss;
    miss_id_t miss_id;
  } wb_t;

  // Each helper takes its own field of the tile index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t line_of(tile_index_t index);
    return index[TileIndexWidth-1:PosWidth];
  endfunction

  function automatic set_t set_of(tile_index_t index);
    return index[PosWidth+:SetWidth];
  endfunction

  function automatic tag_t tag_of(tile_index_t index);
    return index[TileIndexWidth-1-:TagWidth];
  endfunction

  function automatic pos_t pos_of(tile_index_t index);
    return index[PosWidth-1:0];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic addr_t line_addr(addr_t base, line_t line);
    return base + addr_t'({line, 6'b0});
  endfunction

  // Entry installed by a fill that returned an error
  localparam meta_entry_t ErrorEntry = '{
      spare: '0,
      stencil_cleared: 1'b1,
      state: {MaxBlocks{BLK_CLEARED}},
      zmax: '1,
      zmin: '0
  };

endpackage
