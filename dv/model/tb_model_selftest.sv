module tb_model_selftest;
  import cz_pkg::*;
  import cz_model_pkg::*;

  int unsigned failures;

  task automatic expect_true(bit condition, string message);
    if (!condition) begin
      failures++;
      $display("ERROR %s", message);
    end
  endtask

  // LANE NUMBERING
  task automatic check_lanes();
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    int unsigned seen[int unsigned];
    for (int msaa = 0; msaa < 3; msaa++) begin
      seen.delete();
      for (int unsigned slot = 0; slot < 2 << msaa; slot++) begin
        for (int unsigned lane = 0; lane < PktSamples; lane++) begin
          cz_raster::lane_position(msaa_e'(msaa), slot, lane, x, y, sample);
          expect_true(x < 8 && y < 8 && sample < (1 << msaa), "lane outside the tile");
          expect_true(!seen.exists(sample * 64 + y * 8 + x), "lane mapped twice");
          seen[sample*64+y*8+x] = 1;
        end
      end
      expect_true(seen.size() == 64 << msaa, "lanes do not cover the tile");
    end
    cz_raster::lane_position(MSAA_1X, 1, 9, x, y, sample);
    expect_true(x == 5 && y == 4, "1x lane 9 of slot 1");
    cz_raster::lane_position(MSAA_4X, 3, 31, x, y, sample);
    expect_true(x == 7 && y == 3 && sample == 3, "4x lane 31 of slot 3");
  endtask

  // EXPORTED DEPTH TO D24
  task automatic check_export();
    bit [31:0] inputs[$] = '{
        32'h3F00_0000,
        32'h3F00_0001,
        32'h3EFF_FFFF,
        32'h3E80_0000,
        32'h3DCC_CCCD,
        32'h3F7F_FFFF,
        32'h3F80_0000,
        32'h4000_0000,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h7FC0_0000,
        32'hFFC0_0001,
        32'h8000_0000,
        32'hBF80_0000,
        32'h0000_0001,
        32'h0000_0000
    };
    depth_t outputs[$] = '{
        32'h0080_0000,
        32'h0080_0000,
        32'h007F_FFFF,
        32'h0040_0000,
        32'h0019_999A,
        32'h00FF_FFFE,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000,
        32'h0000_0000
    };
    foreach (inputs[i])
      expect_true(cz_ref_model::export_d24(inputs[i]) == outputs[i], $sformatf(
                  "export %08h to D24 gives %06h, expected %06h",
                  inputs[i],
                  cz_ref_model::export_d24(
                      inputs[i]
                  ),
                  outputs[i]
                  ));
  endtask

  // FLOAT ENCODING
  task automatic check_floats();
    expect_true(cz_raster::float_bits(1.0) == 32'h3F80_0000, "1.0");
    expect_true(cz_raster::float_bits(0.5) == 32'h3F00_0000, "0.5");
    expect_true(cz_raster::float_bits(0.1) == 32'h3DCC_CCCD, "0.1");
    expect_true(cz_raster::float_bits(-2.0) == 32'hC000_0000, "-2.0");
    expect_true(cz_raster::float_bits(0.95) == 32'h3F73_3333, "0.95");
  endtask

  // SHARED EDGES
  task automatic check_shared_edges();
    cz_raster raster;
    cz_triangle_t upper;
    cz_triangle_t lower;
    longint unsigned covered;
    int unsigned hits[longint];
    int unsigned x;
    int unsigned y;
    int unsigned sample;
    int unsigned tile_number;
    raster = new(FMT_D24, MSAA_4X, 40, 24);
    upper.x = '{1.5, 33.25, 1.5};
    upper.y = '{2.0, 2.0, 21.0};
    upper.z = '{0.1, 0.2, 0.3};
    upper.layer = 0;
    upper.back_facing = 0;
    lower.x = '{33.25, 33.25, 1.5};
    lower.y = '{2.0, 21.0, 21.0};
    lower.z = '{0.2, 0.4, 0.3};
    lower.layer = 0;
    lower.back_facing = 0;
    covered = raster.draw_triangle(upper, 1);
    covered += raster.draw_triangle(lower, 1);
    tile_number = 0;
    foreach (raster.packets[p]) begin
      for (int unsigned lane = 0; lane < PktSamples; lane++) begin
        if (!raster.packets[p].coverage[lane]) continue;
        cz_raster::lane_position(MSAA_4X, raster.packets[p].pkt_slot, lane, x, y, sample);
        hits[{tile_number, 8'(sample*64+y*8+x)}]++;
      end
      if (raster.packets[p].last) tile_number++;
    end
    expect_true(tile_number == raster.tiles.size(), "one last flag per tile");

    foreach (hits[key]) expect_true(hits[key] == 1, "sample covered twice");

    // Sample 0 (x offset 0.375) sees 31 columns of 1.5..33.25, the others 32
    expect_true(covered == 19 * (31 + 3 * 32), $sformatf("covered %0d", covered));
    expect_true(hits.size() == covered, "hit count");
  endtask

  // FINE TEST AND SAFETY
  task automatic check_model();
    cz_ref_model model;
    cz_raster raster;
    logic [31:0] words[$];
    depth_state_t state;
    hiz_out_t answer;
    result_t result;
    pkt_tag_t tags[$];
    model  = new("selftest");
    raster = new(FMT_D32F, MSAA_1X, 16, 8);
    cz_ref_model::encode_surface(words, 1, MSAA_1X, FMT_D32F, 40'h1000_0000, 40'h1100_0000,
                                 40'h1200_0000, 16, 8);
    model.add_command(words);
    cz_ref_model::encode_clear(words, 1, 1, 32'h3F00_0000, 8'h00);
    model.add_command(words);
    state = cz_ref_model::make_state(FMT_D32F, CMP_LESS);
    cz_ref_model::encode_state(words, state);
    model.add_command(words);
    cz_ref_model::encode_draw_begin(words, 3);
    model.add_command(words);
    raster.uniform_tile(3, 0, 0, 0, 32'h3E80_0000);
    raster.uniform_tile(3, 0, 0, 0, 32'h3F40_0000);
    raster.end_draw(3);
    foreach (raster.tiles[i]) model.add_tile(raster.tiles[i]);
    foreach (raster.packets[i]) begin
      model.add_packet(raster.packets[i]);
      tags.push_back(raster.packets[i].tag);
    end
    expect_true(tags.size() == 4, "two packets per tile");

    answer = '0;
    answer.draw_id = 3;
    answer.answer = HIZ_ACCEPT;
    model.take_answer(answer);
    expect_true(model.errors == 0, "safe ACCEPT flagged");
    result = '0;
    result.tag = tags[0];
    result.pass_mask = '1;
    model.take_result(result);
    result.tag = tags[1];
    model.take_result(result);
    expect_true(model.errors == 0, "pass masks of the first tile");
    answer.answer = HIZ_ACCEPT;
    model.max_messages = 0;
    model.take_answer(answer);
    expect_true(model.errors == 1, "unsafe ACCEPT missed");
    model.run_commands();
    expect_true(model.outstanding() == 2, "results of the second tile");
  endtask

  // LATE QUADS
  // A late draw with one discarded quad, then an early draw on the same samples
  // whose first packet is converted and whose second leaves early
  task automatic check_late();
    cz_ref_model model;
    cz_raster raster;
    logic [31:0] words[$];
    hiz_out_t answer;
    result_t result;
    quad_depth_t depth;
    pkt_tag_t tags[$];
    model  = new("late");
    raster = new(FMT_D32F, MSAA_1X, 16, 8);
    cz_ref_model::encode_surface(words, 1, MSAA_1X, FMT_D32F, 40'h1000_0000, 40'h1100_0000,
                                 40'h1200_0000, 16, 8);
    model.add_command(words);
    cz_ref_model::encode_clear(words, 1, 1, 32'h3F00_0000, 8'h00);
    model.add_command(words);
    cz_ref_model::encode_state(words, cz_ref_model::make_state(FMT_D32F, CMP_LESS));
    model.add_command(words);
    cz_ref_model::encode_draw_begin(words, 3, 1, 0);
    model.add_command(words);
    raster.uniform_tile(3, 0, 0, 0, 32'h3E80_0000);
    raster.end_draw(3);
    foreach (raster.tiles[i]) model.add_tile(raster.tiles[i]);
    foreach (raster.packets[i]) begin
      model.add_packet(raster.packets[i]);
      tags.push_back(raster.packets[i].tag);
    end
    raster.clear_output();
    cz_ref_model::encode_draw_begin(words, 4);
    model.add_command(words);
    raster.uniform_tile(4, 0, 0, 0, 32'h3EC0_0000);
    raster.end_draw(4);
    foreach (raster.tiles[i]) model.add_tile(raster.tiles[i]);
    foreach (raster.packets[i]) begin
      model.add_packet(raster.packets[i]);
      tags.push_back(raster.packets[i].tag);
    end
    expect_true(tags.size() == 4, "two packets per draw");

    answer = '0;
    answer.draw_id = 3;
    answer.answer = HIZ_FINE;
    model.take_answer(answer);
    answer.draw_id = 4;
    model.take_answer(answer);
    expect_true(model.outstanding() == 8, "late tile waits for its returns");
    depth = '0;
    for (int q = 0; q < 8; q++) begin
      model.take_return(tags[0], q, (q == 0) ? 16'h0 : 16'hFFFF, depth);
      model.take_return(tags[1], q, 16'hFFFF, depth);
    end
    expect_true(model.outstanding() == 4, "late tile applied after its returns");

    // Late quads, then the second early packet, then the converted first one
    result = '0;
    result.is_quad = 1;
    for (int q = 0; q < 8; q++) begin
      result.tag = tags[0];
      result.quad_index = 3'(q);
      result.pass_mask = (q == 0) ? 32'h0 : 32'hF << (4 * q);
      model.take_result(result);
      result.tag = tags[1];
      result.pass_mask = 32'hF << (4 * q);
      model.take_result(result);
    end
    result = '0;
    result.tag = tags[3];
    model.take_result(result);
    result.is_quad = 1;
    result.tag = tags[2];
    for (int q = 0; q < 8; q++) begin
      model.take_return(tags[2], q, 16'h000F, depth);
      result.quad_index = 3'(q);
      result.pass_mask  = (q == 0) ? 32'hF : 32'h0;
      model.take_result(result);
    end
    model.run_commands();
    expect_true(model.errors == 0, "late and converted results");
    expect_true(model.outstanding() == 0, "every late and converted result taken");
    expect_true(model.converted_packets == 1, "one converted packet");

    model.max_messages = 0;
    model.take_result(result);
    expect_true(model.errors == 1, "duplicate quad result missed");
  endtask

  // SCENE SIZE
  task automatic check_scene();
    cz_scene scene;
    cz_raster raster;
    cz_ref_model model;
    longint unsigned covered;
    packet_t tile_packets[$];
    int unsigned next_packet;
    void'($urandom(1313));
    scene = new(256, 256, 2, MSAA_4X, FMT_D32F);
    scene.generate_scene();
    raster  = new(FMT_D32F, MSAA_4X, 256, 256);
    covered = 0;
    foreach (scene.triangles[i]) covered += raster.draw_triangle(scene.triangles[i], 1);
    expect_true(covered == scene.covered[0] + scene.covered[1], "scene coverage recount");
    expect_true(scene.covered[0] >= 3 * 256 * 256 * 4, "layer 0 overdraw");
    model = new("scene");
    model.surface.fmt = FMT_D32F;
    next_packet = 0;
    foreach (raster.tiles[i]) begin
      tile_packets.delete();
      do begin
        tile_packets.push_back(raster.packets[next_packet]);
        next_packet++;
      end while (!tile_packets[$].last);
      model.check_stimulus(raster.tiles[i], tile_packets);
    end
    expect_true(model.errors == 0, "scene tile ranges");
    $display("scene: %0d triangles, %0d tiles, %0d packets, %0d covered samples",
             scene.triangles.size(), raster.tiles.size(), raster.packets.size(), covered);
  endtask

  initial begin
    failures = 0;
    check_scene();
    check_lanes();
    check_floats();
    check_export();
    check_late();
    check_shared_edges();
    check_model();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d failures", failures);
    $finish;
  end
endmodule
