cm_demap_coef.v
cm_demap_grid.v
cm_demap_llr.v
cm_demap_tp.v
cm_demap.v
