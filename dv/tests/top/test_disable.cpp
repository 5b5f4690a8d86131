// Disabling commits

#include <cinttypes>

#include "mdp_regs.h"
#include "tb_scene.h"
#include "tb_test.h"

using namespace tb;

// Output 1 runs at 48 x 4 with V1 (RGB565, 44 x 4 at the origin). A commit
// disables it with HACT 39, which the checker accepts because the timing rules
// apply to enabled outputs only, and V1 stays with output 1. The frame start
// after that commit runs V1 and the blender on the odd width with every
// assertion on, the idle port shows nothing, and a later enabling commit
// brings the output back with frames equal to the model.
TOP_TEST(disable_odd_hact) {
  Bench bench(args.options());
  OutputSetup out = test_output(bench, 1, 48, 128, 4, 4, MDP_COLOR(300, 500, 700), MDP_COLOR(0, 1023, 0));
  LayerSetup v1 = noise_graphics_layer(bench, MDP_OWNER_OUT1, MDP_FMT_RGB565, 44, 4, ring_of(0, 1));
  bench.program_output(1, out);
  bench.program_layer(3, v1);
  bench.bring_up(MDP_GO_OUT(1));
  bench.run_frames(1, 2);
  uint64_t frame_cycles = uint64_t(out.vtotal0) * uint64_t(out.line_budget);

  // Disable with an odd width
  OutputSetup off = out;
  off.enable = false;
  off.hact = 39;
  bench.program_output(1, off);
  uint64_t starts = bench.frame_starts(1);
  commit_output(bench, 1);
  expect_committed(bench, 1, "the disabling commit with HACT 39 was not taken");
  bench.run_until([&] { return bench.sink[1]->idle(); }, 4 * frame_cycles, "port 1 to go idle");
  bench.run_until([&] { return bench.frame_starts(1) != starts; }, frame_cycles, "the frame start after the commit");
  log().info("output 1 disabled with HACT 39, port idle at cycle %" PRIu64, bench.cycle());

  // The frame of the disabled output runs unseen
  uint64_t frames = bench.sink[1]->frames_captured();
  bench.run_cycles(3 * frame_cycles);
  if (bench.sink[1]->frames_captured() != frames)
    log().error("port 1 showed %" PRIu64 " frames while disabled", bench.sink[1]->frames_captured() - frames);
  if (!bench.sink[1]->idle()) log().error("port 1 left idle while disabled");

  // Enable again with the first timing
  bench.program_output(1, out);
  commit_output(bench, 1, true);
  expect_committed(bench, 1, "the enabling commit was not taken");
  bench.run_frames(1, 3);
  log().info("output 1 enabled again, %" PRIu64 " frames checked", bench.frames_checked(1));
  bench.check_status();
  return bench.finish(args.name);
}
