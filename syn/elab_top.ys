read_slang -Irtl -f rtl/gct_prompt.f --top gct_top -D SYNTHESIS --keep-hierarchy --unroll-limit=1000000
hierarchy -check -top gct_top
select -module gct_top
proc
opt_clean
check -assert
select -clear
