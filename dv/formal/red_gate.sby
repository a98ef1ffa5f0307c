# Rank gate, issue only of fully staged contexts and operands in rank order

# Unbounded proof by k-induction. The base case reaches the first ALU request (commit in step 3,
# request in step 5, asserted values trail one step), and induction closes at this depth.

[options]
mode prove
depth 7

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_red_gate.sv lmg_formal_red_gate.sv --top lmg_formal_red_gate
prep -top lmg_formal_red_gate

[files]
--pycode-begin--
# Take the sources relative to this file, so that the proof runs from any clone and folder
import os
here = os.path.dirname(os.path.abspath(sbyfile))
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_red_gate.sv", "dv/formal/lmg_formal_red_gate.sv"):
    output(os.path.normpath(os.path.join(here, "..", "..", name)))
--pycode-end--
