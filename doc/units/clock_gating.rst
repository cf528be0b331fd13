Clock gating
------------

Each engine sits behind one ``yd_clock_gate``. The gate is open while the
engine has a routed demand or pending work of any kind (buffered training,
candidates, pattern updates, metadata in flight or being written back),
during a flush, while ``cfg.clock_force`` is set, and while ``test_en_i`` is
high. Clearing an engine's enable stops new training only, and work already
inside the engine drains before its clock stops.
