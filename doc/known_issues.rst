Known issues
============

Each entry is a feature not yet built, a target not yet met or a test that fails, with its reason.

* Check-pattern is not built. It comes after the datapath runs end to end at the top level.
* The spy buffers are not built. They come last in the build order, after the two-context bank
  and recovery.
* The coverage, formal and mutant targets are not yet in CI. They are added once every unit runs
  at the top level.
* ``make pnr`` and ``make synth`` have not been run. The layout and full-size synthesis flow is
  not set up yet.
