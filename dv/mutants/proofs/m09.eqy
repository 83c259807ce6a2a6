# Saturation at the bottom of the calibration range: a value equal to SAMPLE_MIN
# saturates to SAMPLE_MIN, which is the value itself, so <= and < give the same output.
# scripts/mutants.py runs this from build/mutants/m09, where gold/ is the product RTL
# and rtl/ the mutated copy.

[gold]
read_slang gold/dln_pkg.sv gold/dln_ingress_cal.sv --top dln_ingress_cal
prep -top dln_ingress_cal

[gate]
read_slang rtl/dln_pkg.sv rtl/dln_ingress_cal.sv --top dln_ingress_cal
prep -top dln_ingress_cal

[strategy sat]
use sat
depth 2
