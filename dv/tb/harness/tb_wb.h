// Top-level testbench: write-back test steps

#ifndef TB_WB_H
#define TB_WB_H

#include <cstdint>
#include <string>

#include "mdp_model.h"
#include "tb_bench.h"
#include "tb_scene.h"

namespace tb {

// A small display on port 0 with one ARGB8888 layer, for captures of blender 0
struct SmallScene {
  OutputSetup out;
  LayerSetup layer;
};
SmallScene small_scene(Bench& bench, int hact, int vact, int vtotal);
// An ARGB8888 layer of width x rows over a fresh filled surface of surface_rows rows
LayerSetup argb_layer(Bench& bench, int owner, int width, int rows, int surface_rows, int win_x, int win_y,
                      RingSetup ring);
// Program the scene, bring port 0 up and show one frame
bool show_scene(Bench& bench, const SmallScene& scene);

// A capture of blender 0 at w x h, through the matrix for the YUV formats
WbSetup blender_capture(int fmt, int w, int h);
// The same at the scene's size, or scaled to half size in both directions
WbSetup scene_capture(const SmallScene& scene, int fmt);
WbSetup half_capture(int fmt, int w, int h);
// A fresh surface for a write-back format of w x rows (rows of plane 0)
void wb_surface(Bench& bench, WbSetup& s, int w, int rows);
// GO for write-back. For a blender source it is written just after the
// source's commit line, so that its commit and table copy end long before
// the next frame start.
bool wb_commit(Bench& bench, int port);
// A fresh surface of out_w x rows, the program and its commit
bool commit_capture(Bench& bench, WbSetup& s, int rows, int port);
// START of the layers owned by write-back, then the frame
bool wb_start_frame(Bench& bench);

// WB_STATUS, with the given event bits required and the others required clear
uint32_t expect_status(Bench& bench, uint32_t want, uint32_t mask, const char* when);
void clear_status(Bench& bench);
// IRQ_STATUS with the write-back event bit set
void expect_irq(Bench& bench, uint32_t bit, const char* name);
// The running capture abandoned for a bus error: WB_STATUS with bus error in
// the mask's bits, WB_ERROR raised (and WB_DONE not, when the mask holds done),
// then both cleared
bool expect_bus_error(Bench& bench, uint64_t abandoned, uint32_t mask, const char* when);
// After a capture that went wrong: the next one done, after port_frames frames of port 0 shown, then cleared
bool expect_next_capture(Bench& bench, uint64_t done, int port_frames = 0);
// Counters and status at the end of a capture run
void report_wb(Bench& bench, const char* name);
// The status checks, the report and the verdict of a test
int finish_wb(Bench& bench, const std::string& test, const char* name);

// G0 owned by write-back, 41 x 5 ARGB8888 at 0x1000, in a model's shadow bank
void program_g0_for_wb(mdp::Model& model);

}  // namespace tb

#endif
