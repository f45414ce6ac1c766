# Bracken-RSP reference model
