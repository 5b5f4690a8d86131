// Shared helpers of the rotation tests

#ifndef TEST_ROTATION_COMMON_H
#define TEST_ROTATION_COMMON_H

#include "mdp_regs.h"
#include "tb_scene.h"

namespace tb {

// Bytes of one element of a tiled plane, 0 for a plane the format does not have
inline int element_bytes(int fmt, int plane) {
  if (plane == 1) {
    if (fmt == MDP_FMT_NV12 || fmt == MDP_FMT_NV21) return 2;
    return fmt == MDP_FMT_P010 ? 4 : 0;
  }
  switch (fmt) {
    case MDP_FMT_ARGB8888:
    case MDP_FMT_ABGR8888:
    case MDP_FMT_RGBA8888:
    case MDP_FMT_BGRA8888:
    case MDP_FMT_ARGB2101010:
      return 4;
    case MDP_FMT_RGB565:
    case MDP_FMT_ARGB1555:
    case MDP_FMT_ARGB4444:
    case MDP_FMT_P010:
      return 2;
    case MDP_FMT_INDEX8:
    case MDP_FMT_NV12:
    case MDP_FMT_NV21:
      return 1;
    default:
      return 0;
  }
}

// A rotated layer over a surface crop, unscaled, at a screen position
inline LayerSetup rotated_layer(int owner, const TiledSurface& surface, int rotation, int crop_x, int crop_y,
                                int crop_w, int crop_h, int win_x, int win_y, uint32_t fill_color) {
  LayerSetup s;
  s.owner = owner;
  use_tiled(s, surface, rotation);
  s.crop_x = crop_x;
  s.crop_y = crop_y;
  s.crop_w = crop_w;
  s.crop_h = crop_h;
  s.win_x = win_x;
  s.win_y = win_y;
  s.win_w = crop_h;
  s.win_h = crop_w;
  s.fill_color = fill_color;
  return s;
}

}  // namespace tb

#endif
