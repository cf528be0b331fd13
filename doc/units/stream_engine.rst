Stream engine
-------------

The stream engine has 32 trackers over 4 KB regions, or 2 MB when ``huge`` is
set, with 16-bit hashed region tags and LRU replacement. A tracker sets its
direction after three accesses that move the same way. A trained tracker keeps
its prefetch frontier ``degree`` lines ahead of the latest access in its
direction and generates only the lines between the old and the new frontier,
nearest first.
