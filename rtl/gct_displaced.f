-f rtl/gct_prompt.f
