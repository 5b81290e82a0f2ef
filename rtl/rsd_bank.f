rtl/rsd_bank_timer.v
rtl/rsd_bank_entry.v
rtl/rsd_bank.v
