rtl/cls/lrs_parser.sv
rtl/cls/lrs_classifier.sv
rtl/cls/lrs_cpu_tx.sv
