# Replay buffer keeps every unacknowledged flit (unbounded, k-induction)

[options]
mode prove
multiclock off
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_replay_nak_queue.sv lmg_replay.sv lmg_formal_replay.sv --top lmg_formal_replay
prep -top lmg_formal_replay

[files]
--pycode-begin--
# Sources by absolute path from this file's folder, so that the proof runs from any directory.
# The harness file holds the stand-in for the RAM wrapper, so rtl/lmg_ram_1p.sv is not read.
import os
root = os.path.join(os.path.dirname(os.path.abspath(sbyfile)), "..", "..")
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_replay_nak_queue.sv", "rtl/lmg_replay.sv",
             "dv/formal/lmg_formal_replay.sv"):
    output(os.path.normpath(os.path.join(root, name)))
--pycode-end--
