// every case has a default, so that values outside the items give a defined result under unique too
-Wno-case-redundant-default
// width casts in parameterized code are no-ops at some sizes and needed at others
-Wno-useless-cast
