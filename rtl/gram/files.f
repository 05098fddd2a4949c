cm_gram_cell.v
cm_gram.v
