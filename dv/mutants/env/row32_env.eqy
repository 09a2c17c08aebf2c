# the push path is left unmatched, so no partition cuts the clamp off the fifo
[match row32_env]
gold-nomatch legal_push
gold-nomatch u_fifo.i_push
gold-nomatch u_fifo.accept
gold-nomatch u_fifo.push_count
gold-nomatch u_fifo.slot
gold-nomatch room
gold-nomatch u_fifo.room
