syn/layout/avp_link_rx_front.v
