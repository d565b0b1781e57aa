hierarchy -check -top tic_top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
# every array is built from flops, none may be inferred as a memory
memory_collect
select -assert-none t:$mem t:$mem_v2
flatten
opt_clean
check -assert
