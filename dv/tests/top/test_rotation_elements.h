// Element sizes of tiled planes

#ifndef TEST_ROTATION_ELEMENTS_H
#define TEST_ROTATION_ELEMENTS_H

#include "mdp_regs.h"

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

}  // namespace tb

#endif
