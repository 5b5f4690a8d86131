====================
Read ownership model
====================

Every AXI read beat that returns to Murree-DPU either lands in the ring of the plane that issued its
burst or is dropped. ``mdp_fetch`` and ``mdp_pbuf`` keep this rule with an epoch per layer, and two Murphi
models check it. The rules seen at the ports are in the Murree-DPU interface specification, sections
Fetch, Pixel buffer and rings, Errors and containment, and Read ownership. This document gives the
mechanism behind them, the decisions that the models forced, and what the models leave out.

Protocol
========

Issue and reservation
---------------------

A plane's address generator offers its next burst. The fetch arbiter picks one plane per cycle, and in
that cycle the burst's beats are reserved in the plane's ring and a record (plane, beat count) is pushed
into its layer's in-order record FIFO. The AR channel then carries the burst with ``ARID`` set to the
layer. A plane may issue only while its free space covers the whole burst, so a ring can never be
overfilled by data in flight.

Return and retirement
---------------------

Bursts of one ID return in order, so the oldest record of the layer always describes the returning beat.
The fetch counts the beats of that record and retires it on ``RLAST``, whatever the count. The count is
only used to detect an early ``RLAST`` or a late one. A beat is written into the ring at the plane's
write pointer, and the burst is published (its beats added to the ring's data level) when its last beat
has been written into the RAM without any error on the way.

Epochs
------

The epoch of a layer advances at its start pulse (every frame or field start, and every commit that
disables the layer, changes its owner or changes its rings) and at a hit. When it advances, every record
still in the layer's FIFO belongs to an older epoch. The fetch therefore keeps, per layer, the number of
its oldest records that are stale: at an advance it is set to the FIFO level, and each retirement of a
stale record decrements it. This is exactly "each burst carries the epoch at which it was issued", because
a layer's bursts retire in issue order, and it cannot wrap however many epochs pass while a burst is
delayed. A beat of a stale record is dropped and never reaches the buffer. At the same advance the
buffer empties the layer's rings (all pointers and counts to zero, the ring settings latched again at a
start), and beats of that layer still inside the buffer are cancelled.

After an advance the layer issues nothing until all its bursts of older epochs have returned. A burst
whose last beat never comes back (its ``RLAST`` beat returned with another layer's ID, for example)
would otherwise stay at the head of the record FIFO and take the first beats of the next frame as its
own. If a layer has bursts outstanding and for 8,192 cycles neither a beat with its ID arrives nor a
burst of it is accepted, those bursts are taken as lost and forgotten. A burst is outstanding from its AR
handshake, so a burst still waiting for ``ARREADY`` is not timed, its handshake starts the time again, and
frame starts do not restart it. When any of the
forgotten bursts belongs to the current epoch, this is an error event and hits the layer. The time is well above the longest legal wait, which is a 4 us stall plus 1.5 us of
latency plus 128 bursts queued ahead at the bandwidth cap.

Buffer pipeline
---------------

A beat takes the following path, one register per step:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - c
     - R handshake (``RREADY`` high)
   * - c + 1
     - Classified against the oldest record of its layer (R register)
   * - c + 2
     - Pushed into the staging queue at the plane's write pointer (fetch output register)
   * - write slot
     - Written into the RAM with a partner from the other column, published if it ends its burst

The RAM is two columns of 256-bit words. Even cycles are write slots and odd cycles are read slots, and
a write slot with nothing staged is given to a read. The decision for a slot is taken in the cycle before
it and registered as the RAM command. A write slot takes the oldest staged beat and, as its partner,
the first later beat in the other column that is also the oldest staged beat of its own plane. A read
slot serves one plane, round robin, reading two words from the read pointer whenever the ring holds at least two, and one only when it holds one. The words reach the
push port two cycles after the RAM command, and the plane is not granted again until its consumer's
room signal has seen the push.

``RREADY`` is a register that is high when the staging queue, after this cycle's push and take, has room
for three more beats: the two that may already be past the handshake and the next one.

Reallocation
------------

A ring can be given to another plane at any commit, because the commit that takes it away advances the
holder's epoch and the holder's older beats never write the RAM afterwards. The configuration checker
keeps the rings of enabled layers disjoint across owners (Murree-DPU interface specification, section
Checker rules), and the rings of one owner may be exchanged freely, since all its layers start
together.

Models
======

Both models are in ``dv/murphi`` and run with ``make model`` (Debian package rumur, C compiled with
``-O2 -mcx16``). Each fails on any violated assertion, invariant or unreached cover point.

.. list-table::
   :header-rows: 1

   * - Model
     - Level
     - Size
   * - ``read_ownership.m``
     - One step per message: issue, R beat, frame start, commit, consume. A beat that no state
       expects is an error.
     - Two layers of one plane, two owners, four beats of RAM in segments of two, frames of two bursts
       (two beats and one), three bursts in flight, two memory faults per run.
   * - ``pbuf_pipeline.m``
     - One step per clock cycle, with the R register, the fetch output register, the record and ring
       tables, the staging queue with its pairing rule, the RAM command, the read pipeline and the
       consumer FIFO. Only the stalls and bypasses of the design are present.
     - Two layers of one plane, a ring of two words each in four words of RAM (one row per column), a
       staging queue of four, frames of three bursts (one, one and two beats), three bursts in flight,
       one error response and two start events per run.

The environment is free in both models: the memory returns any outstanding ID's next beat at any time,
starts and commits happen at any time, and consumers take data at any pace. In the message model the
memory may also answer with an error response, an early or late ``RLAST``, a beat for an ID with
nothing outstanding, or the last beat of a frame's final burst with the other layer's ID. The message
model forgets a layer's bursts when the memory holds nothing more of that ID, which stands for the
8,192-cycle time. Starts in the cycle model may disable a layer, move it to the other ring or swap the
two rings.

The properties checked are:

.. list-table::
   :header-rows: 1

   * - Property
     - How it is checked
   * - Ownership
     - Every RAM write is of the current epoch, for an enabled layer, inside the writer's current ring and
       outside every other enabled ring.
   * - Data
     - Every word a consumer receives was written in the current epoch, belongs to its plane, is read once
       (a word is forgotten once read or flushed) and belongs to a burst already published.
   * - Order
     - Every word a consumer receives is the next one of its frame, and every written beat is the next
       beat of the oldest record.
   * - Deadlock
     - From every reachable state, a cooperative environment (memory returns everything correctly,
       consumers drain, no starts or commits) completes every started frame and returns every burst
       within a bound of 32 steps or 64 cycles. The state is restored after the check.
   * - Reachability
     - Cover points for the case of DR-3 (a released layer with beats in flight while its range is in use
       by another layer), a stale beat after a hit, two beats in one write slot from two planes, a dead
       beat waiting in the staging queue, read data held off by ``RREADY``, and swapped rings with data
       in flight.

Decisions
=========

The first model runs and runs of the models with one design rule removed gave the counterexamples below.
Each rule is in the RTL, and each case has a directed test in the unit testbench (``dv/unit/memory``).

.. list-table::
   :header-rows: 1

   * - Decision
     - Counterexample without it
     - Test
   * - Bursts retire on ``RLAST``, never on a beat count.
     - After an early ``RLAST`` the record and the memory disagree by one burst forever, and the next
       frame never completes.
     - ``memory_dr2_early_rlast``, ``memory_dr2_late_rlast``
   * - A commit that releases a layer advances its epoch in the cycle of the commit.
     - DR-3 in three steps: a beat of the released layer is written after the layer was disabled.
     - ``memory_dr3_two_outputs``
   * - A hit advances the epoch, so that the remaining bursts of the layer are dropped.
     - A hit layer still publishes later bursts of the bad frame.
     - ``memory_dr2_error_last_beat``, ``memory_cex_hit_then_start``
   * - A beat whose ID has a burst outstanding is taken as that burst's next beat. It is caught only when
       the burst's ``RLAST`` comes early or late.
     - Found by the first run: a stray beat sent while nothing was outstanding reached the fetch after the
       layer had issued, and was written as live data. A stray beat without ``RLAST`` is therefore always
       caught, and a stray beat with ``RLAST`` for an ID whose oldest burst has one beat cannot be told
       from that beat.
     - ``memory_cex_stray_ahead_of_burst``, ``memory_dr2_stray_id``
   * - After an epoch advance the layer issues nothing until its older bursts have returned.
     - A last beat lost in one frame leaves a record that takes the next frame's first beat as its own,
       and the beat is written out of step.
     - ``memory_cex_lost_rlast``
   * - Bursts of a quiet ID are forgotten, and a lost burst of the current epoch hits the layer.
     - A frame whose last beat was lost never completes.
     - ``memory_cex_lost_rlast``
   * - A beat classified in the cycle of its layer's start is stale, even though the stale count changes
       only at the end of that cycle.
     - An old-epoch beat is passed to the buffer.
     - ``memory_cex_start_with_beats_in_pipeline``
   * - Staged beats of a flushed plane stay in the queue, marked dead, and are discarded in their write
       slot.
     - A dead beat is written over the new epoch's data.
     - ``memory_cex_start_with_beats_in_pipeline``
   * - A flush cancels the RAM write of the same cycle.
     - An old-epoch beat is written in the flush cycle, into a ring that may already belong to another
       plane.
     - The cycle model only. At the ports the word cannot be seen, because the new holder's beats
       overwrite it before they are published.
   * - A flush cancels every read on its way to the push port, and ``o_pb_valid`` is low in the flush
       cycle.
     - An old-epoch word is pushed after the consumer restarted.
     - ``memory_cex_start_with_beats_in_pipeline``
   * - A plane with a read in flight is not granted again until the consumer's room reflects the push.
     - Consumer FIFO overflow.
     - ``memory_cex_one_grant_fifo``
   * - A burst is published when its last beat is written into the RAM, not when it arrives.
     - A word is read before it was written.
     - every data test, ``memory_cex_partner_oldest_of_plane``
   * - A write partner must be the oldest staged beat of its plane.
     - Not reachable with two planes, whose beats always alternate columns. With three planes, a
       burst's last beat could be written and published before an older beat of the same burst.
     - ``memory_cex_partner_oldest_of_plane``
   * - A flush releases the whole reservation, and space is released when the RAM is read.
     - The reservation of dropped bursts is never returned, and the plane never issues again.
     - ``memory_random_1`` to ``memory_random_6``

Other decisions that the models take as given:

- A hit found in the cycle of the layer's start belongs to the frame that ends. The error is counted
  but the new frame is not hit (specification, Errors and containment).
- An error event is counted once per bad burst, at its first bad beat, whether the burst is current or
  stale, and once per stray burst (beats of an ID with nothing outstanding, up to ``RLAST``).
- A beat whose ``RID`` names no layer (4 to 7) is accepted and dropped. It hits nothing and is not
  counted.
- Two faults cannot be told from correct traffic, because AXI returns no address: a stray beat with
  ``RLAST`` for an ID whose oldest burst has one beat, and a lost last beat followed in the same frame by
  a single-beat burst of the same ID. In both the stray or following beat is taken as the missing one.
  Neither model sends them.
- The fetch issues nothing for a layer in the cycle of its start, and the buffer takes the ring settings
  only at a start. Therefore a commit that changes the active bank one cycle before the start pulse
  cannot move a ring under data in flight.

What the models leave out
=========================

- One plane per layer. Two-plane formats differ only in the plane field of the record, and the partner
  rule that matters with three or more planes is left to the unit testbench.
- Burst splitting, addresses, thresholds and QoS: the message model issues whenever space allows, which
  covers every threshold setting.
- The AR channel handshake: a burst reaches the memory when it is issued.
- Reset, and IDs that name no layer.
- The 8,192-cycle time itself: the message model forgets bursts only when nothing of that ID is left,
  which holds when the memory never takes longer than that.
- A staging queue that overflows: ``RREADY`` drops in the cycle model (a cover point shows it), but its
  rings hold four beats in all, so the queue of four cannot overflow whatever ``RREADY`` does. The
  queue depth of eight and the three-beat margin are checked by an assertion in ``mdp_pbuf`` and by
  ``memory_dr11_rate``.

Results
=======

Measured with ``make model`` on an 8-core machine. The times are those of the verifiers, and generating
and compiling the cycle model's C takes about a minute more.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - ``read_ownership.m``
     - 122,441
     - 6,501,359
     - 4.7 s
   * - ``pbuf_pipeline.m``
     - 1,439,850
     - 23,173,308
     - 56.2 s

The cycle model's verifier used 6.5 minutes of processor time spread over the eight cores. It has not
been run on a smaller machine, where you should expect it to take proportionally longer.
