read_slang -Irtl -f rtl/gct_prompt.f --top gct_top -D SYNTHESIS
synth -top gct_top -noabc
tee -o build/synth/stat.txt stat
