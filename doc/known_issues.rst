Known issues
============

Each line is a test that fails, a target that is missed or a feature that is not built yet,
with its reason. Tests listed in ``dv/known_failing.txt`` run in ``make test`` and are reported
there without failing the run.

Features not built yet
----------------------

* Coverage, formal and the CI stage that runs them are not set up. The requirements add them
  once every unit runs at the top level.
* Timing at 480 MHz on ASAP7 has been checked only for the units listed in the synthesis
  document. The rest is pipelined by design and not yet measured.

Weaknesses found by reasoning or probes
---------------------------------------

* A message cut at ``s_axis`` by a start beat travels without an end-of-message descriptor. The
  receiver closes it with the error bit only when the next message of the same VC starts or the
  message reaches 32 granules, so its delivery can be late.
* Messages held in the reorder RAM when a link is re-initialized are dropped without a
  ``lost_message`` count.
* A receive buffer presents a message only when it is complete, so a re-initialization never
  ends a message already in delivery with the error bit. The rule is kept in the specification
  for a future cut-through buffer.
* Training has no time-out, so a port without a peer stays in training. Mask it from the result
  multicast with ``PORT_MASK``.
