Event counters
--------------

Thirty-two counters of 48 bits live in one ``yd_ram_1r1w`` of 64 x 64 fed
by per-event pre-counters in flops, which a round-robin sweep adds into the
macro. A read returns the macro word plus its pre-counter. A counter is read
low half first, and the low read latches the high half. The events are the
fields of ``yd_events_t``, driven by the ``evt_*`` strobes named in this
document. The counter index of each event and the clear bit are assigned with
the counter block.
