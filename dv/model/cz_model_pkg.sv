package cz_model_pkg;
  import cz_pkg::*;

  // Triangle as the rasterizer model takes it, positions in pixels
  typedef struct {
    real x[3];
    real y[3];
    real z[3];
    int unsigned layer;
    bit back_facing;
  } cz_triangle_t;

  // Expected result of one packet
  typedef struct {
    pkt_tag_t tag;
    smask_t   pass_mask;
    smask_t   unknown_mask;  // lanes whose outcome depends on undefined samples
  } cz_expect_t;

  `include "cz_raster.svh"
  `include "cz_scene.svh"
  `include "cz_ref_model.svh"
  `include "cz_ddpcm_model.svh"

endpackage
