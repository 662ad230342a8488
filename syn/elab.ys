read_slang -Irtl -f rtl/gct_prompt.f --top gct_top -D SYNTHESIS
hierarchy -check -top gct_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
tee -o build/elab/stat.txt stat
