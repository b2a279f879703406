# runs of the gec_crt, gec_rul and gec_csr testbenches, also read by dv/coverage.mk
CRC_RUNS  := crt crt_small rul rul_small csr
CRC_SEEDS := 1 2 3

CRC_TOP_crt       := tb_crt
CRC_TOP_crt_small := tb_crt
CRC_TOP_rul       := tb_rul
CRC_TOP_rul_small := tb_rul
CRC_TOP_csr       := tb_csr

CRC_PAR_crt_small := -GCRIT_PER_BANK=5
CRC_PAR_rul_small := -GRULE_NUM=20
