# Loader bank choice: for the auxiliary set (beam N_USER) both branches read the bank
# select of entry N_USER, so taking the first branch one beam further changes nothing.
# The mutated line only drives loader_bank, so both designs are cut down to the logic
# that forms loader_bank and compared there.
# scripts/mutants.py runs this from build/mutants/m14, where gold/ is the product RTL
# and rtl/ the mutated copy.

[gold]
read_slang gold/dln_pkg.sv gold/dln_wbank_pkg.sv gold/dln_ram_pkg.sv gold/dln_ram_1r1w.sv gold/dln_wbank_tables.sv --top dln_wbank_tables
hierarchy -top dln_wbank_tables
proc
flatten
memory -nomap
select -set cone w:loader_bank %ci*
select -set cone @cone c:* %i
submod -name bank_choice @cone
hierarchy -top bank_choice
prep -top bank_choice

[gate]
read_slang rtl/dln_pkg.sv rtl/dln_wbank_pkg.sv rtl/dln_ram_pkg.sv rtl/dln_ram_1r1w.sv rtl/dln_wbank_tables.sv --top dln_wbank_tables
hierarchy -top dln_wbank_tables
proc
flatten
memory -nomap
select -set cone w:loader_bank %ci*
select -set cone @cone c:* %i
submod -name bank_choice @cone
hierarchy -top bank_choice
prep -top bank_choice

[strategy sat]
use sat
depth 2
