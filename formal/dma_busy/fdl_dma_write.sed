# The Yosys front end has no $onehot0 outside assertions
s/\$onehot0(/1 >= $countones(/
