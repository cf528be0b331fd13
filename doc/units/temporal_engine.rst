Temporal engine
---------------

The temporal engine trains only on routed demands that missed the L2 or were
the first use of a prefetched line. A PC-indexed training table keeps each
PC's previous trigger line and the end of its last successor walk. A trigger
*A* records the pair (previous line of its PC, *A*) and then follows
successors up to the degree. When *A* is the successor that the PC's last
walk predicted, the walk resumes where that walk ended. The walk end advances
only over successors the engine pushed, in the same way as the stride
engine's generated count.

Metadata lives in the L2's reserved ways as 64-byte lines of eight 64-bit
(trigger tag, successor) pairs, whose bit layout is fixed with the engine. A
64-line metadata cache is built from eight ``yd_ram_1r1w`` of 64 x 64, one
pair slot each, so an insert is one write and a lookup one read of all
eight. Tags, valid, dirty and pending bits are flops. A miss reserves its
victim line and a tracker slot before it issues the read, so a response is
always accepted and is written straight into its reserved line. At most 8
accesses are in flight, none two to the same metadata line, and a dirty
victim is written back before its line is reused. Training goes before walks,
and a walk step that finds no free read slot ends the walk. The metadata port
limits training to about 8 / (2 x latency) triggers a cycle, and demands
beyond that are dropped and counted.
