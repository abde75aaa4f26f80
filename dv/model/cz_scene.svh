class cz_scene;
  int unsigned width;
  int unsigned height;
  int unsigned layers;
  msaa_e msaa;
  fmt_e fmt;
  real min_side;
  real max_side;
  real min_depth;
  real max_depth;
  real overdraw;

  cz_triangle_t triangles[$];
  longint unsigned covered[int unsigned];  // per layer

  function new(int unsigned width = 256, int unsigned height = 256, int unsigned layers = 2,
               msaa_e msaa = MSAA_4X, fmt_e fmt = FMT_D32F);
    this.width = width;
    this.height = height;
    this.layers = layers;
    this.msaa = msaa;
    this.fmt = fmt;

    // Square sides of 64 to 1,024 pixels at 1,920, scaled to the width
    min_side = 64.0 * width / 1920.0;
    max_side = 1024.0 * width / 1920.0;
    min_depth = 0.05;
    max_depth = 0.95;
    overdraw = 3.0;
  endfunction

  static function real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  function cz_triangle_t random_triangle(int unsigned layer);
    cz_triangle_t triangle;
    real side;
    real origin_x;
    real origin_y;
    side = uniform(min_side, max_side);
    origin_x = uniform(0.0, real'(width));
    origin_y = uniform(0.0, real'(height));
    for (int v = 0; v < 3; v++) begin
      triangle.x[v] = origin_x + uniform(-side / 2.0, side / 2.0);
      triangle.y[v] = origin_y + uniform(-side / 2.0, side / 2.0);
      triangle.z[v] = uniform(min_depth, max_depth);
    end
    triangle.layer = layer;
    triangle.back_facing = 0;
    return triangle;
  endfunction

  // Triangles of every layer until each reaches its overdraw, in one shuffled order
  function void generate_scene();
    cz_raster counter;
    cz_triangle_t triangle;
    longint unsigned target;
    counter = new(fmt, msaa, width, height);
    triangles.delete();
    target = longint'(overdraw * real'(width) * real'(height) * real'(msaa_samples(msaa)));
    for (int unsigned layer = 0; layer < layers; layer++) begin
      covered[layer] = 0;
      while (covered[layer] < target) begin
        triangle = random_triangle(layer);
        covered[layer] += counter.draw_triangle(triangle, 0);
        counter.clear_output();
        triangles.push_back(triangle);
      end
    end
    triangles.shuffle();
  endfunction

  // Keeps the triangles whose bounding box reaches the window, in their order.
  // The rasterizer clips them once its origin is the window's corner.
  function void keep_window(int unsigned x, int unsigned y, int unsigned window_width,
                            int unsigned window_height);
    cz_triangle_t kept[$];
    real min_x;
    real max_x;
    real min_y;
    real max_y;
    foreach (triangles[i]) begin
      min_x = triangles[i].x[0];
      max_x = triangles[i].x[0];
      min_y = triangles[i].y[0];
      max_y = triangles[i].y[0];
      for (int v = 1; v < 3; v++) begin
        if (triangles[i].x[v] < min_x) min_x = triangles[i].x[v];
        if (triangles[i].x[v] > max_x) max_x = triangles[i].x[v];
        if (triangles[i].y[v] < min_y) min_y = triangles[i].y[v];
        if (triangles[i].y[v] > max_y) max_y = triangles[i].y[v];
      end
      if (max_x < real'(x) || min_x >= real'(x + window_width)) continue;
      if (max_y < real'(y) || min_y >= real'(y + window_height)) continue;
      kept.push_back(triangles[i]);
    end
    triangles = kept;
  endfunction

  // Hash of the triangle list, to show that two runs drew the same scene
  function bit [31:0] checksum();
    bit [31:0] hash;
    bit [63:0] words[3];
    hash = 32'h811C_9DC5;
    foreach (triangles[i]) begin
      for (int v = 0; v < 3; v++) begin
        words[0] = $realtobits(triangles[i].x[v]);
        words[1] = $realtobits(triangles[i].y[v]);
        words[2] = $realtobits(triangles[i].z[v]);
        foreach (words[w]) begin
          hash = (hash ^ words[w][31:0]) * 32'h0100_0193;
          hash = (hash ^ words[w][63:32]) * 32'h0100_0193;
        end
      end
      hash = (hash ^ 32'(triangles[i].layer)) * 32'h0100_0193;
    end
    return hash;
  endfunction

endclass
