=========
Test plan
=========

The block is verified by unit testbenches for the hardest units and by the top-level C++ harness, which
checks every port against the transaction-level reference model. Both are written from the interface
specification. The project's test list names every test that runs today, and the design review table names
the tests that cover each review finding. This plan lists the cases that are still to be written, because
their units are not built yet or because no test reaches them yet.

Cases for units not built yet
=============================

.. list-table::
   :header-rows: 1

   * - Unit
     - Case
     - Check
   * - Video layers
     - A displayed 1/2 downscale of a 3840-wide NV12 surface on a 4K60 output within ``LINE_BUDGET``
       (DR-7, DR-18)
     - zero underflow pixels, output bit-exact to the model
   * - Video layers
     - A 1/4 downscale of a 3840-wide surface at a line budget of 1,920 cycles, and one cycle less
     - the first runs with zero underflow, the second is rejected
   * - Video layers
     - NV12 upscaled 2x on port 0 together with two full-width ARGB8888 layers, and port 1 at 1920 wide,
       under the use-case-1 memory conditions
     - zero underflow pixels, bit-exact on both ports
   * - Video layers
     - A scaled layer ending exactly at the right and bottom screen edges, and partly off screen on each side
     - derived source rectangle and phases, bit-exact output
   * - Video layers
     - Format unpacking and BT.709 conversion of the same surfaces
     - within 2 LSB at 8 bits of ffmpeg's rawvideo conversions
   * - Monitor
     - CRC over a region with the expected value committed together with new content (DR-14)
     - no mismatch on the first frame of the new program; a changed pixel raises ``CRC_MISMATCH``
   * - Monitor
     - A region that stops changing
     - ``FROZEN`` after ``FREEZE_FRAMES`` equal results

Cases not reached yet
=====================

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - An early read and a late start injected into the top-level harness
     - the harness's checks on a port's first frame fire
   * - The pixel buffer's staging queue filled by a memory model that returns beats faster than the buffer
     writes them
     - no overflow, ``RREADY`` low only when the queue is nearly full
