Throttle
--------

``yd_throttle`` keeps, for each engine, the window counts and the degree cap
that the interface specification describes under Feedback throttle, and
drives the caps into the routing of the allocation table. It also holds the
entry registers of ``congestion_i``, ``fb_unused_i`` and ``fb_late_i``, and
selects the congestion clamp of the registered level.

.. list-table:: Ports of ``yd_throttle``
   :header-rows: 1
   :widths: 24 8 26 42

   * - Port
     - Dir
     - Type
     - Use
   * - ``cfg_i``
     - in
     - ``yd_cfg_t``
     - ``throttle_window`` (*W*), ``throttle_unused`` (*T*) and
       ``congestion_clamp``
   * - ``congestion_i``
     - in
     - 2
     - ``congestion_i`` of the block
   * - ``fb_unused_i``, ``fb_late_i``
     - in
     - ``yd_feedback_t``
     - Feedback ports of the block. They are registered on entry, so an
       event on a port in cycle *t* is counted in cycle *t*\+1. The line
       field is not used.
   * - ``issued_i``
     - in
     - 4
     - ``u_pf_queue.evt_issued_o``, one-hot, high in the issue handshake
       cycle
   * - ``congestion_o``
     - out
     - 2
     - Registered congestion level, 0 after reset, for ``u_pf_queue``
   * - ``congestion_clamp_o``
     - out
     - ``yd_degree_t``
     - CLAMP\ *k* of the registered level *k*, for ``u_alloc_table``
   * - ``degree_cap_o``
     - out
     - ``yd_degree_t`` [4]
     - Cap per engine, registered, 9 after reset
   * - ``status_o``
     - out
     - ``yd_throttle_status_t``
     - Window counts and caps for THROTTLE_STATE
   * - ``evt_fb_unused_o``, ``evt_fb_late_o``
     - out
     - 4
     - The registered feedback event of each engine, for the FB_UNUSED and
       FB_LATE counters

The entry registers load in every cycle without a gate. The congestion level
and the two feedback valid bits are reset, and the engine fields take no
reset. The event outputs are the same per-engine decode that the counts use.

Each engine has an issued count, an unused count and a late count of 8 bits,
and a 4-bit cap. The feedback counts saturate at 255. The issued count needs
no saturation, because a window ends at the issue that brings it to *W* and
a window shortened below the count ends at the next issue.

The window end compares the unused count *u*, including a registered feedback
event of the same cycle, with the product *P* = *T* x *W*, formed every cycle
from the configuration. The share is above the threshold when 256 x *u* > *P*,
which for an integer *u* holds exactly when *u* > *P*\[15:8]. It is below half
of the threshold when 512 x *u* < *P*, which holds exactly when 2 x *u* <
ceil(*P* / 256). No divider is used. Only one prefetch issues a cycle, so one
comparison, on the unused count of the issuing engine, serves all four.

A cap set at the end of cycle *t* reaches ``routed_o`` of a record whose
*n*\+1 is *t*\+1 or later. The allocation table forms the degree as
max(1, min(*d*, 9, cap, *C*)), so a training engine never gets a degree of 0
from the throttle.

Storage and cost
~~~~~~~~~~~~~~~~

The window counts and caps stay in 112 reset flops without clock gates, and
the entry registers in 8 more. Unit synthesis of ``yd_throttle``
(``YD_TOP=yd_throttle make synth``) gave 1,342 standard cells, with a worst
register to register slack of 2,095 ps at 320 MHz at the slow corner. That run
predates the entry registers and the clamp select, which sat in ``yd_pf``
then, and it has not been repeated. A version with a gate per engine for each
count and for the cap (16 gates, each opened by its own feedback or issue
event, a window end or a zero window) gave 1,416 cells. Every count already
takes its old value through its incrementer when its event is absent, so a
gate removes no multiplexer and only adds the gate and its enable.
