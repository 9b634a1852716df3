# Kloten-ISP reference model
