// Hit counts of the test plan's cover points, printed at the end of a test.
package cz_cover_pkg;
  import cz_pkg::*;

  class cz_cover;
    static longint unsigned hits[string];

    // Per-lane points are counted in arrays and named only in the report
    static longint unsigned depth_write[2][8][2];  // format, function, depth write
    static longint unsigned depth_msaa[3][8];  // MSAA mode, function
    static longint unsigned stencil[2][3][8];  // face, case, operation
    static longint unsigned d32f_lane[4];  // negative zero, NaN, +inf, -inf

    static function void hit(string name);
      hits[name]++;
    endfunction

    static function void depth_test(fmt_e fmt, msaa_e msaa, cmp_e func, bit write);
      depth_write[fmt][func][write]++;
      if (msaa <= MSAA_4X) depth_msaa[msaa][func]++;
    endfunction

    // Case 0 is the stencil fail operation, 1 depth fail, 2 pass
    static function void stencil_op(bit back, int unsigned which, stencil_op_e op);
      stencil[back][which][op]++;
    endfunction

    static function void d32f_incoming(logic [31:0] value);
      if (value == 32'h8000_0000) d32f_lane[0]++;
      else if (value[30:23] == 8'hFF && value[22:0] != 0) d32f_lane[1]++;
      else if (value == 32'h7F80_0000) d32f_lane[2]++;
      else if (value == 32'hFF80_0000) d32f_lane[3]++;
    endfunction

    // Float32 depth written by the shader
    static function void exported(fmt_e fmt, logic [31:0] value);
      string suffix;
      suffix = fmt == FMT_D24 ? "d24" : "d32f";
      if (value[30:23] == 8'hFF && value[22:0] != 0) hit({"export_nan_", suffix});
      else if (value[30:23] == 8'hFF) hit({"export_inf_", suffix});
      else if (value == 32'h8000_0000) hit({"export_neg_zero_", suffix});
      else if (value[31]) hit({"export_negative_", suffix});
      else if (value > 32'h3F80_0000) hit({"export_above_one_", suffix});
    endfunction

    static function void report();
      string names[8] = '{
          "never",
          "less",
          "equal",
          "lequal",
          "greater",
          "notequal",
          "gequal",
          "always"
      };
      string ops[8] = '{
          "keep",
          "zero",
          "replace",
          "incr_sat",
          "decr_sat",
          "invert",
          "incr_wrap",
          "decr_wrap"
      };
      string cases[3] = '{"fail", "zfail", "pass"};
      string modes[3] = '{"1x", "2x", "4x"};
      string formats[2] = '{"d24", "d32f"};
      string d32f[4] = '{"neg_zero", "nan", "pos_inf", "neg_inf"};
      string faces[2] = '{"front", "back"};
      longint unsigned all[string];
      all = hits;
      for (int f = 0; f < 2; f++)
      for (int c = 0; c < 8; c++)
      for (int w = 0; w < 2; w++)
      if (depth_write[f][c][w] != 0)
        all[$sformatf("depth_%s_write%0d_%s", names[c], w, formats[f])] = depth_write[f][c][w];
      for (int m = 0; m < 3; m++)
      for (int c = 0; c < 8; c++)
      if (depth_msaa[m][c] != 0)
        all[$sformatf("depth_%s_%s", names[c], modes[m])] = depth_msaa[m][c];
      for (int b = 0; b < 2; b++)
      for (int k = 0; k < 3; k++)
      for (int o = 0; o < 8; o++)
      if (stencil[b][k][o] != 0)
        all[$sformatf("stencil_%s_%s_%s", faces[b], cases[k], ops[o])] = stencil[b][k][o];
      for (int v = 0; v < 4; v++)
      if (d32f_lane[v] != 0) all[{"d32f_lane_", d32f[v]}] = d32f_lane[v];
      foreach (all[name]) $display("COVER %s %0d", name, all[name]);
      $display("COVER POINTS %0d", all.num());
    endfunction
  endclass
endpackage
