python3 dv/model/test_model.py
