rtl/crl_pkg.sv
-f rtl/common/crl_common.f
-f rtl/ingress/crl_ingress.f
-f rtl/sequencer/crl_sequencer.f
-f rtl/risk/crl_risk.f
-f rtl/instrument/crl_instrument.f
-f rtl/dispatch/crl_dispatch.f
-f rtl/order_pool/crl_order_pool.f
-f rtl/ladder/crl_ladder.f
-f rtl/match/crl_match.f
-f rtl/auction/crl_auction.f
-f rtl/journal/crl_journal.f
-f rtl/report/crl_report.f
-f rtl/control/crl_control.f
rtl/crl_engine.sv
