Known issues
============

Each line names a test that is marked ``known`` in its list, or a target or
feature that is not met yet, with the reason.
