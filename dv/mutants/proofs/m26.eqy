# Quarter-turn input of a rotation CORDIC built without the pre-rotation stage: the
# port is unused when PREROT is 0, so its constant does not matter.
# scripts/mutants.py runs this from build/mutants/m26, where gold/ is the product RTL
# and rtl/ the mutated copy.

[gold]
read_slang gold/dln_pkg.sv gold/dln_qrd_pkg.sv gold/dln_cordic_stage.sv gold/dln_cordic_quarter.sv gold/dln_cordic_rot.sv gold/dln_qrd_forget.sv gold/dln_qrd_gain.sv gold/dln_qrd_icell.sv --top dln_qrd_icell
prep -flatten -top dln_qrd_icell
opt -full

[gate]
read_slang rtl/dln_pkg.sv rtl/dln_qrd_pkg.sv rtl/dln_cordic_stage.sv rtl/dln_cordic_quarter.sv rtl/dln_cordic_rot.sv rtl/dln_qrd_forget.sv rtl/dln_qrd_gain.sv rtl/dln_qrd_icell.sv --top dln_qrd_icell
prep -flatten -top dln_qrd_icell
opt -full

[collect *]
group *

[strategy sat]
use sat
depth 2
