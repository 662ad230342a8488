read_slang -Irtl -f rtl/gct_displaced.f --top gct_top -G Build=gct_pkg::BUILD_DISPLACED -D SYNTHESIS --keep-hierarchy --unroll-limit=1000000
hierarchy -check -top gct_top
select -module gct_top
proc
opt_clean
check -assert
select -clear
