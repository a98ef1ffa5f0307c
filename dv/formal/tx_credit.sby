# Transmit credit: conserved per VC, never negative, never over the grant (unbounded, k-induction)

[options]
mode prove
multiclock off
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_tx_pkg.sv lmg_tx_credit.sv lmg_formal_tx_credit.sv --top lmg_formal_tx_credit
prep -top lmg_formal_tx_credit

[files]
--pycode-begin--
# Sources by absolute path from this file's folder, so that the proof runs from any directory
import os
root = os.path.join(os.path.dirname(os.path.abspath(sbyfile)), "..", "..")
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_tx_pkg.sv", "rtl/lmg_tx_credit.sv",
             "dv/formal/lmg_formal_tx_credit.sv"):
    output(os.path.normpath(os.path.join(root, name)))
--pycode-end--
