+incdir+rtl
