foreach lib [glob $::env(LIB_DIR)/*_RVT_SS_nldm*.lib*] {
  read_liberty $lib
}
read_db $::env(ODB)
read_sdc $::env(SDC)
report_checks -path_delay max -format full -digits 1 -group_path_count 1
report_worst_slack -max -digits 1
report_tns -digits 1
