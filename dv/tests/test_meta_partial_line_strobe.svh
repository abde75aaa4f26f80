// A query result placed right behind a metadata surface whose entries end
// inside their last 64-byte line must survive every write of that line
task automatic meta_line_round(cz_env env, cz_model_flow flow, int unsigned round,
                               int unsigned width, int unsigned height);
  localparam cz_addr_t RoundStride = 40'h00_0010_0000;
  localparam int unsigned GuardBytes = 64;  // untouched bytes checked past the result
  bit [31:0] words[$];
  bit [31:0] done;
  cz_addr_t depth_base;
  cz_addr_t stencil_base;
  cz_addr_t meta_base;
  cz_addr_t result;
  cz_addr_t guard_end;
  int unsigned tiles_x;
  int unsigned tiles;
  int unsigned last;
  int unsigned changed;
  longint unsigned stray_before;
  longint unsigned waited;
  bit [63:0] wanted;
  bit [63:0] value;
  draw_id_t draw_id;
  string name;

  depth_base = cz_model_flow::DepthBase + round * RoundStride;
  stencil_base = cz_model_flow::StencilBase + round * RoundStride;
  meta_base = cz_model_flow::MetaBase + round * RoundStride;
  tiles_x = (width + 7) / 8;
  tiles = tiles_x * ((height + 7) / 8);
  last = tiles - 1;
  result = meta_base + tiles * MetaEntryBytes;
  guard_end = {result[AddrWidth-1:6], 6'b0} + MetaLineBytes + GuardBytes;
  draw_id = draw_id_t'(round + 1);
  name = $sformatf(
      "%0d x %0d (%0d tiles, %0d bytes into the last line)",
      width,
      height,
      tiles,
      (tiles * MetaEntryBytes) % MetaLineBytes
  );
  stray_before = env.mem.stray_write_beats;

  // Software fills everything past the metadata up to the guard end
  for (cz_addr_t addr = result; addr < guard_end; addr++) env.mem.write_byte(addr, 8'hA5);

  // SURFACE, CLEAR AND FLUSH
  cz_ref_model::encode_surface(words, 1, MSAA_1X, FMT_D24, depth_base, stencil_base, meta_base,
                               width, height);
  flow.raster.set_surface(FMT_D24, MSAA_1X, width, height);
  flow.command(words);
  flow.clear(1, 1, 32'h00FF_FFFF, 8'h00);
  flow.flush_and_wait();

  // ONE COUNTED DRAW ON THE LAST TILE
  flow.set_state(cz_ref_model::make_state(FMT_D24, CMP_LESS));
  cz_ref_model::encode_query_begin(words, 0);
  flow.command(words);
  flow.draw_begin(draw_id);
  flow.raster.uniform_tile(draw_id, 0, last % tiles_x, last / tiles_x, 32'h0010_0000);
  flow.raster.end_draw(draw_id);
  flow.send();
  cz_ref_model::encode_query_end(words, 0, result);
  flow.command(words);

  // RESULT WRITTEN
  flow.wait_model();
  waited = 0;
  do begin
    env.read_reg(RegQueryDone, done);
    if (done[0]) break;
    env.wait_cycles(16);
    waited += 16;
  end while (waited < 100_000);
  env.check(done[0], $sformatf("%s: QUERY_DONE[0] not set", name));
  env.check(
      flow.model.query_result_address.size() == round + 1 &&
                flow.model.query_result_address[round] == result,
      $sformatf("%s: the model has no result for this round", name));
  wanted = flow.model.query_value[round];
  env.check(wanted == 64, $sformatf(
            "%s: the model counts %0d passed samples, the stimulus has 64", name, wanted));
  value = env.mem.read_word64(result);
  env.check(
      value == wanted, $sformatf(
      "%s: result at 0x%010h after QUERY_DONE is %016h, expected %0d", name, result, value, wanted
      ));

  // RESULT AFTER THE METADATA WRITE-BACK
  flow.flush_and_wait();
  value = env.mem.read_word64(result);
  env.check(value == wanted, $sformatf(
            "%s: result at 0x%010h after FLUSH is %016h, expected %0d", name, result, value, wanted
            ));
  flow.decompress_and_check(0, 1);
  value = env.mem.read_word64(result);
  env.check(value == wanted, $sformatf(
            "%s: result at 0x%010h after DECOMPRESS and FLUSH is %016h, expected %0d",
            name,
            result,
            value,
            wanted
            ));
  changed = 0;
  for (cz_addr_t addr = result + 8; addr < guard_end; addr++)
    if (env.mem.read_byte(addr) != 8'hA5) changed++;
  env.check(changed == 0, $sformatf(
            "%s: %0d bytes between the result and 0x%010h changed", name, changed, guard_end));
  env.check(env.mem.stray_write_beats == stray_before, $sformatf(
            "%s: %0d write beats strobed bytes their stream may not write",
            name,
            env.mem.stray_write_beats - stray_before
            ));
  $display("meta_partial_line_strobe: %s result %016h, %0d stray write beats", name, value,
           env.mem.stray_write_beats - stray_before);
endtask

task automatic test_meta_partial_line_strobe(cz_env env);
  cz_model_flow flow;
  int unsigned sizes[7][2] = '{
      '{8, 32},
      '{24, 24},
      '{16, 8},
      '{8, 88},
      '{40, 8},
      '{80, 56},
      '{56, 72}
  };
  flow = new(env, "meta_partial_line_strobe");
  flow.stress();
  env.cfg.watchdog_cycles = 1_000_000;
  env.mem.strobe_check = 1'b1;
  flow.start_checker();
  foreach (sizes[round]) meta_line_round(env, flow, round, sizes[round][0], sizes[round][1]);
  flow.finish();
endtask
`CZ_TEST(meta_partial_line_strobe)
