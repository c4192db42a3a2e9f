Known Issues
============

This list holds every test that fails, every target that is not met and every feature that is not
yet built in this release, with one line and its reason each. A test on this list stays in the
suite and keeps running.
