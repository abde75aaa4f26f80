task automatic test_fill_error(cz_env env);
  localparam int unsigned TileX = 2;
  localparam int unsigned TileY = 1;
  cz_model_flow flow;
  depth_t values[$];
  addr_t tile_address;
  bit [31:0] info;
  bit [31:0] address_low;
  bit [31:0] address_high;
  addr_t error_address;
  int unsigned index;
  flow = new(env, "fill_error");
  flow.stress();
  env.cfg.watchdog_cycles = 6_000_000;
  void'($urandom(env.cfg.seed + 1212));
  flow.start_checker();
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // 128 tiles of 1 KiB, twice the tile cache, every tile RAW in memory
  flow.set_surface(128, 64, 1, MSAA_4X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(1);
  for (int unsigned tile_y = 0; tile_y < 8; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 16; tile_x++)
      flow.raster.value_tile(1, 0, tile_x, tile_y, values, 100);
  flow.raster.end_draw(1);
  flow.draw_begin(2);
  cover_other_tiles(flow, 2, TileX, TileY, flow.raster.encode_depth(0.05));
  flow.raster.end_draw(2);
  flow.send();
  flow.flush_and_wait();

  // The next fill of the tile's depth gets SLVERR
  index = flow.model.tile_index(0, TileX, TileY);
  tile_address = flow.model.depth_address(index, 0, 0, 0);
  env.mem.fail_next_read(tile_address, tile_address + 4 * 256);
  for (int sample = 0; sample < 4; sample ++) flow.model.mark_depth_undefined(index, sample);
  flow.draw_begin(3);
  flow.raster.value_tile(3, 0, TileX, TileY, values, 50);
  flow.raster.end_draw(3);
  flow.send();
  flow.wait_model();

  // Eviction and a read back, half the samples defined again by ALWAYS
  flow.draw_begin(4);
  cover_other_tiles(flow, 4, TileX, TileY, flow.raster.encode_depth(0.02));
  flow.raster.end_draw(4);
  flow.send();
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_ALWAYS));
  flow.draw_begin(5);
  flow.raster.value_tile(5, 0, TileX, TileY, values, 50);
  flow.raster.end_draw(5);
  flow.send();
  flow.decompress_and_check(0, 1);

  // Error registers
  env.read_reg(RegAxiErrInfo, info);
  env.read_reg(RegAxiErrAddrLo, address_low);
  env.read_reg(RegAxiErrAddrHi, address_high);
  error_address = {address_high[7:0], address_low};
  $display("fill_error: AXI_ERR_INFO %08h address %010h", info, error_address);
  env.check(info[31] && info[3:0] == STR_TILE && !info[4] && info[6:5] == AxiRespSlverr, $sformatf(
            "AXI_ERR_INFO %08h, expected a valid TILE read SLVERR", info));
  env.check(error_address >= tile_address && error_address < tile_address + 4 * 256, $sformatf(
            "AXI_ERR address %010h outside the tile at %010h", error_address, tile_address));
  env.expect_reg(RegAxiErrCount, 1, '1, "AXI_ERR_COUNT");
  env.expect_reg(RegIrqStatus, 32'h2, 32'h2, "IRQ_STATUS AXI error");
  env.write_reg(RegIrqStatus, 32'h2);
  env.expect_reg(RegAxiErrInfo, 0, '1, "AXI_ERR_INFO after clearing IRQ_STATUS[1]");
  flow.finish();
endtask
`CZ_TEST(fill_error)
