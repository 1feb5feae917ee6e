# Sunfish-DSSS reference model
