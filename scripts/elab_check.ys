# Elaboration check

hierarchy -check

# List variables that are read but never assigned
setundef -anyseq t:$buf
log elab: undriven
select -list t:$anyseq %co3 w:* %i w:$auto* %d
log elab: end
select -assert-none t:$anyseq

# List latches (read_slang has already lowered every process)
log elab: latches
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
log elab: end
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Find loops, conflicting drivers and undriven ports across units
flatten
check -assert
