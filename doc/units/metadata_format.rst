Metadata format
^^^^^^^^^^^^^^^

