# Prove the M24 fault equivalent on the assignment it changes
read_slang dv/mutants/eqy/m24_least.sv --top m24_least -G FAULT=0
rename m24_least gold
design -stash gold
read_slang dv/mutants/eqy/m24_least.sv --top m24_least -G FAULT=1
rename m24_least gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
sat -verify -prove-asserts -show-ports miter
