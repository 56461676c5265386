+incdir+../include
../common/als_rst_sync.v
../common/als_sync_bit.v
../common/als_sync_pulse.v
als_afifo_control.v
als_afifo.v
als_mac_crc.v
als_mac_rx_pack.v
als_mac_rx_1g.v
als_mac_rx_10g.v
als_mac_tx_edit.v
als_mac_tx_1g.v
als_mac_tx_10g.v
als_port_time.v
als_port_core.v
als_port_1g.v
als_port_10g.v
