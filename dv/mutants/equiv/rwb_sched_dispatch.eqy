# M015: decode_half_q differs from reset until the first start_accept, and is read only
# through decode_done, which needs decode_busy_q. It is proved inside one partition with
# decode_busy_q and both readers. The struct to the collect side carries decode_done and
# start_accept, so its partition joins them, or it would cut decode_done from its guard.
[match rwb_sched_dispatch]
gold-nomatch decode_half_q
gate-nomatch decode_half_q

[partition rwb_sched_dispatch]
merge decode_busy_q,decode_done,dispatch_collect_decode,/^g_half\[\d\]\.half_decoded$/
