task automatic test_reset_mid_traffic(cz_env env);
  cz_model_flow flow;
  depth_t values[$];
  bit [31:0] id_value;
  flow = new(env, "reset_mid_traffic");
  flow.stress();
  env.cfg.watchdog_cycles = 4_000_000;
  void'($urandom(env.cfg.seed + 1111));
  flow.start_checker();
  values.delete();
  repeat (16) values.push_back(flow.raster.encode_depth(0.1 + real'($urandom_range(800)) / 1000.0));

  // Traffic on every port, cut by a reset
  flow.set_surface(256, 128, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 0);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  flow.draw_begin(1);
  for (int unsigned tile_y = 0; tile_y < 16; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
      flow.raster.value_tile(1, 0, tile_x, tile_y, values, 60);
  flow.raster.end_draw(1);
  flow.send();
  env.wait_cycles(1500);
  env.reset(8);

  // APB access in the first cycle after reset
  env.read_reg(RegId, id_value);
  env.check(id_value == IdValue, $sformatf("ID after reset reads %08h", id_value));
  // This read completes in cycle 6, the first with qaccept_no high, so STATUS
  // has left its reset value 0x0000000A
  env.expect_reg(RegStatus, 32'h0000_0002, '1, "STATUS after the reset exit");
  qchannel_check_reset_exit(env, "reset_mid_traffic");
  flow.model.reset();
  flow.model.name = "reset_mid_traffic after reset";

  // Normal frame after reset, every tile written again
  flow.set_surface(256, 128, 1, MSAA_1X, FMT_D24);
  flow.clear(1, 1, flow.raster.encode_depth(1.0), 8'h21);
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LEQUAL));
  flow.draw_begin(2);
  for (int unsigned tile_y = 0; tile_y < 16; tile_y++)
    for (int unsigned tile_x = 0; tile_x < 32; tile_x++)
      flow.raster.value_tile(2, 0, tile_x, tile_y, values, 60);
  flow.raster.end_draw(2);
  flow.send();
  flow.decompress_and_check(0, 1);
  flow.finish();
endtask
`CZ_TEST(reset_mid_traffic)
