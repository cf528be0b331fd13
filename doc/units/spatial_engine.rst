Spatial engine
--------------

The spatial engine works on regions of 2 KB (32 lines). A 32-entry
accumulation table holds the region, the trigger PC hash, the trigger offset
and a 32-bit footprint. The first access to a region allocates an entry and
reads the pattern history at a 9-bit index hashed from PC hash and trigger
offset. Lines whose 2-bit counter is 2 or more are prefetched, nearest the
trigger first, up to the degree. An evicted entry rewrites its whole pattern
row, +1 for each touched line and -1 for each untouched line, saturating. The
pattern history is 512 x 64 bits in four ``yd_ram_1r1w`` banks of 128 x 64, so
an update's write never takes a read slot. Each row has a valid flop cleared
at reset, and an invalid row reads as all counters zero. Two reads that meet
in one bank are resolved by a small buffer, and an update that overflows it is
dropped and counted.
